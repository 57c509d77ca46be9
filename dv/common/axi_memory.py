# ============================================================================
# axi_memory.py
# AXI4 memory with fixed latency and bounded reads
# ============================================================================

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.sparse_memory import SparseMemory

OKAY = 0
SLVERR = 2
DECERR = 3


@dataclass
class Burst:
    id: int
    addr: int
    len: int
    size: int
    burst: int
    cycle: int
    beats: list = field(default_factory=list)
    data_cycle: int = None
    resp: int = OKAY
    due: int = 0
    delay: int = 0

    @property
    def nbytes(self):
        return (self.len + 1) << self.size

    def beat_address(self, index):
        return (self.addr & ~((1 << self.size) - 1)) + (index << self.size)


@dataclass
class ErrorRule:
    """Error responses for accesses of one kind that match an address test.

    count limits how many accesses get the error (None for no limit), and
    rate is the chance that a matching access gets it. delay adds cycles to
    the response of each access that gets it.
    """

    kind: str
    resp: int = SLVERR
    low: int = 0
    high: int = 1 << 40
    count: int = 1
    rate: float = 1.0
    match: object = None
    delay: int = 0
    hits: list = field(default_factory=list)

    def applies(self, burst, kind):
        if kind != self.kind or self.count == 0:
            return False
        if not self.low <= burst.addr < self.high:
            return False
        return self.match is None or self.match(burst)


class LatencyMemory:
    """AXI4 subordinate on the cocotbext-axi sparse memory.

    Reads return after read_latency cycles with at most reads_in_flight
    bursts open, and write responses follow the last data beat by
    write_latency cycles. arready is held low while reads_in_flight bursts
    are open. Ready signals can be withheld at random, and read and write
    responses can be delayed further at random, by up to jitter cycles or
    by read_jitter and write_jitter where those are set. Every handshake
    is seen at the clock edge, so hooks get exact cycles.
    """

    def __init__(self, dut, clock, reset_n, prefix="m_axi", read_latency=200,
                 write_latency=200, reads_in_flight=16, seed=1, size=1 << 40):
        self.dut = dut
        self.clock = clock
        self.reset_n = reset_n
        self.mem = SparseMemory(size)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.reads_in_flight = reads_in_flight
        self.random = random.Random(seed)
        self.ready_chance = 1.0
        self.jitter = 0
        self.read_jitter = None
        self.write_jitter = None
        self.error_for = None
        self.rules = []
        self.on_rresp = None
        self.on_aw = None
        self.on_write = None
        self.on_bresp = None
        self.on_read = None
        self.on_violation = None
        self.cycle = 0
        self.max_read_latency = 0
        self.max_write_latency = 0
        self.counts = {"reads": 0, "writes": 0, "read_bytes": 0, "write_bytes": 0}
        self.sig = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "awid", "awaddr", "awlen", "awsize", "awburst", "awvalid", "awready",
            "wdata", "wstrb", "wlast", "wvalid", "wready",
            "bid", "bresp", "bvalid", "bready",
            "arid", "araddr", "arlen", "arsize", "arburst", "arvalid", "arready",
            "rid", "rdata", "rresp", "rlast", "rvalid", "rready")}
        self.beat_bytes = len(self.sig["wdata"]) // 8
        self._clear()
        self._drive_idle()
        cocotb.start_soon(self._run())

    # ------------------------------------------------------------------------
    # State
    # ------------------------------------------------------------------------

    def _clear(self):
        self.aw_queue = deque()
        self.w_queue = deque()
        self.open_writes = []
        self.b_queue = deque()
        self.read_queue = deque()
        self.r_beats = deque()
        self.reads_open = 0
        self.read_started = deque()
        self.driven = {"awready": 0, "wready": 0, "arready": 0, "bvalid": 0, "rvalid": 0}
        self.held = {}

    def _drive_idle(self):
        for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
            self.sig[name].value = 0

    def outstanding(self):
        return bool(self.aw_queue or self.w_queue or self.open_writes or self.b_queue
                    or self.read_queue or self.r_beats)

    # ------------------------------------------------------------------------
    # Error injection
    # ------------------------------------------------------------------------

    def inject(self, kind, resp=SLVERR, low=0, high=1 << 40, count=1, rate=1.0, match=None,
               delay=0):
        """Answer the next count matching reads or writes with resp."""
        rule = ErrorRule(kind, resp, low, high, count, rate, match, delay)
        self.rules.append(rule)
        return rule

    def clear_errors(self):
        self.rules = []

    def _response_for(self, burst, kind):
        if self.error_for:
            return self.error_for(burst, kind)
        for rule in self.rules:
            if rule.applies(burst, kind) and (rule.rate >= 1.0 or self.random.random() < rule.rate):
                if rule.count is not None:
                    rule.count -= 1
                rule.hits.append((burst.addr, self.cycle))
                burst.delay = rule.delay
                return rule.resp
        return OKAY

    def violation(self, message):
        if self.on_violation:
            self.on_violation(message)
        else:
            raise AssertionError(message)

    # ------------------------------------------------------------------------
    # Clock loop
    # ------------------------------------------------------------------------

    async def _run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1
            if not int(self.reset_n.value):
                if self.outstanding() or any(self.driven.values()) or self.held:
                    self._clear()
                    self._drive_idle()
                continue
            self._sample()
            self._drive()

    def _sample(self):
        sig = self.sig
        cycle = self.cycle
        if int(sig["awvalid"].value):
            self._check_held("aw", ("awid", "awaddr", "awlen", "awsize", "awburst"))
            if self.driven["awready"]:
                burst = Burst(int(sig["awid"].value), int(sig["awaddr"].value),
                              int(sig["awlen"].value), int(sig["awsize"].value),
                              int(sig["awburst"].value), cycle)
                self._check_burst(burst, "write")
                self.aw_queue.append(burst)
                self.open_writes.append(burst)
                self.held.pop("aw", None)
                if self.on_aw:
                    self.on_aw(burst)
        else:
            self._check_dropped("aw")
        if int(sig["wvalid"].value):
            self._check_held("w", ("wdata", "wstrb", "wlast"))
            if self.driven["wready"]:
                self.w_queue.append((int(sig["wdata"].value), int(sig["wstrb"].value),
                                     int(sig["wlast"].value)))
                self.held.pop("w", None)
        else:
            self._check_dropped("w")
        if self.driven["bvalid"] and int(sig["bready"].value):
            burst = self.b_queue.popleft()
            self.open_writes.remove(burst)
            self.max_write_latency = max(self.max_write_latency, cycle - burst.data_cycle)
            if self.on_bresp:
                self.on_bresp(burst, cycle)
        if int(sig["arvalid"].value):
            self._check_held("ar", ("arid", "araddr", "arlen", "arsize", "arburst"))
            if self.driven["arready"]:
                burst = Burst(int(sig["arid"].value), int(sig["araddr"].value),
                              int(sig["arlen"].value), int(sig["arsize"].value),
                              int(sig["arburst"].value), cycle)
                self._check_burst(burst, "read")
                self.held.pop("ar", None)
                self._accept_read(burst)
        else:
            self._check_dropped("ar")
        if self.driven["rvalid"] and int(sig["rready"].value):
            beat = self.r_beats.popleft()
            if beat[3]:
                self.reads_open -= 1
                started = self.read_started.popleft()
                self.max_read_latency = max(self.max_read_latency, cycle - started)
                if self.on_rresp:
                    self.on_rresp(beat[4], cycle)
        self._match_writes()

    def _check_held(self, channel, names):
        """A valid not yet taken must hold its payload."""
        values = tuple(int(self.sig[name].value) for name in names)
        previous = self.held.get(channel)
        if previous is not None and previous != values:
            self.violation(f"AXI {channel} payload changed while valid waited for ready")
        self.held[channel] = values

    def _check_dropped(self, channel):
        if channel in self.held:
            self.violation(f"AXI {channel} valid dropped before ready")
            self.held.pop(channel)

    def _check_burst(self, burst, kind):
        if burst.burst != 1:
            self.violation(f"{kind} at {burst.addr:#x}: burst type {burst.burst}, INCR expected")
        if (1 << burst.size) > self.beat_bytes:
            self.violation(f"{kind} at {burst.addr:#x}: size {burst.size} wider than the bus")
        start = burst.addr & ~((1 << burst.size) - 1)
        if (start & 0xFFF) + burst.nbytes > 0x1000:
            self.violation(f"{kind} at {burst.addr:#x}: burst crosses 4 KiB")

    def _accept_read(self, burst):
        self.reads_open += 1
        self.read_started.append(self.cycle)
        self.counts["reads"] += 1
        self.counts["read_bytes"] += burst.nbytes
        low, high = burst.addr, burst.addr + burst.nbytes
        for write in self.open_writes:
            if write.addr < high and low < write.addr + write.nbytes:
                self.violation(f"read at {burst.addr:#x} while write at {write.addr:#x} "
                               f"awaits its response")
        if self.on_read:
            self.on_read(burst)
        resp = self._response_for(burst, "read")
        burst.resp = resp
        jitter = self.jitter if self.read_jitter is None else self.read_jitter
        due = self.cycle + self.read_latency + burst.delay + self.random.randint(0, jitter)
        if self.read_queue:
            due = max(due, self.read_queue[-1][0])
        beats = []
        for index in range(burst.len + 1):
            address = burst.beat_address(index)
            lane = address % self.beat_bytes
            chunk = self.mem.read(address, 1 << burst.size)
            data = int.from_bytes(bytes(chunk), "little") << (8 * lane)
            beats.append((burst.id, data, resp, index == burst.len, burst))
        self.read_queue.append((due, beats))

    def _match_writes(self):
        while self.aw_queue and self.w_queue:
            burst = self.aw_queue[0]
            data, strobe, last = self.w_queue.popleft()
            index = len(burst.beats)
            burst.beats.append((data, strobe))
            if bool(last) != (index == burst.len):
                self.violation(f"write at {burst.addr:#x}: wlast on beat {index} of {burst.len + 1}")
            address = burst.beat_address(index)
            lane = address % self.beat_bytes
            lanes = ((1 << (1 << burst.size)) - 1) << lane
            if strobe & ~lanes:
                self.violation(f"write at {burst.addr:#x}: strobes {strobe:#x} outside lanes {lanes:#x}")
            base = address - lane
            payload = data.to_bytes(self.beat_bytes, "little")
            if index == 0:
                burst.resp = self._response_for(burst, "write")
            resp = burst.resp
            if resp == OKAY:
                run_start = None
                for byte in range(self.beat_bytes + 1):
                    on = byte < self.beat_bytes and (strobe >> byte) & 1
                    if on and run_start is None:
                        run_start = byte
                    elif not on and run_start is not None:
                        self.mem.write(base + run_start, payload[run_start:byte])
                        run_start = None
            if index == burst.len:
                self.aw_queue.popleft()
                burst.data_cycle = self.cycle
                self.counts["writes"] += 1
                self.counts["write_bytes"] += bin(strobe).count("1")
                if self.on_write:
                    self.on_write(burst)
                jitter = self.jitter if self.write_jitter is None else self.write_jitter
                due = self.cycle + self.write_latency + burst.delay + self.random.randint(0, jitter)
                if self.b_queue:
                    due = max(due, self.b_queue[-1].due)
                burst.due = due
                self.b_queue.append(burst)

    def _drive(self):
        sig = self.sig
        chance = self.ready_chance

        def pick():
            return 1 if chance >= 1.0 or self.random.random() < chance else 0

        self._set("awready", pick())
        self._set("wready", pick())
        self._set("arready", pick() if self.reads_open < self.reads_in_flight else 0)

        if self.read_queue and self.read_queue[0][0] <= self.cycle:
            due, beats = self.read_queue.popleft()
            self.r_beats.extend(beats)
        if self.r_beats:
            rid, data, resp, last, _ = self.r_beats[0]
            if not self.driven["rvalid"] or self.driven.get("rbeat") is not self.r_beats[0]:
                sig["rid"].value = rid
                sig["rdata"].value = data
                sig["rresp"].value = resp
                sig["rlast"].value = int(last)
                self.driven["rbeat"] = self.r_beats[0]
            self._set("rvalid", 1)
        else:
            self._set("rvalid", 0)

        if self.b_queue and self.b_queue[0].due <= self.cycle:
            burst = self.b_queue[0]
            if self.driven.get("bburst") is not burst:
                sig["bid"].value = burst.id
                sig["bresp"].value = burst.resp
                self.driven["bburst"] = burst
            self._set("bvalid", 1)
        else:
            self._set("bvalid", 0)

    def _set(self, name, value):
        if self.driven[name] != value:
            self.sig[name].value = value
            self.driven[name] = value

    # ------------------------------------------------------------------------
    # Backdoor
    # ------------------------------------------------------------------------

    def read(self, address, length):
        return bytes(self.mem.read(address, length))

    def write(self, address, data):
        self.mem.write(address, bytes(data))

    def zero(self, address, length):
        end = address + length
        while address < end:
            page = address & ~0xFFF
            if address == page and end - address >= 0x1000:
                self.mem.segs.pop(page, None)
                address += 0x1000
            else:
                chunk = min(end, page + 0x1000) - address
                self.mem.write(address, bytes(chunk))
                address += chunk
