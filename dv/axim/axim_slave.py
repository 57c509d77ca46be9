# ============================================================================
# axim_slave.py
# AXI4 memory with per-ID ordering and error injection
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

OKAY = 0
SLVERR = 2
DECERR = 3


class ReorderMemory:
    """AXI4 subordinate that answers each ID in order and different IDs in
    any order. Every burst gets its own random latency, so reads and write
    responses of different IDs overtake each other. Ready signals are
    withheld at random, and error_for(kind, address) picks a response code.
    """

    def __init__(self, dut, seed=1, latency=(4, 40), ready_chance=1.0, prefix="m_axi"):
        self.dut = dut
        self.random = random.Random(seed)
        self.latency = latency
        self.ready_chance = ready_chance
        self.valid_chance = 1.0
        self.error_for = lambda kind, address: OKAY
        self.mem = {}
        self.sig = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "awid", "awaddr", "awlen", "awsize", "awburst", "awvalid", "awready",
            "wdata", "wstrb", "wlast", "wvalid", "wready",
            "bid", "bresp", "bvalid", "bready",
            "arid", "araddr", "arlen", "arsize", "arburst", "arvalid", "arready",
            "rid", "rdata", "rresp", "rlast", "rvalid", "rready")}
        self.beat_bytes = len(self.sig["wdata"]) // 8
        self.aw_log = []
        self.ar_log = []
        self.max_reads = 0
        self.clear()
        cocotb.start_soon(self.run())

    def clear(self):
        self.cycle = 0
        self.aw_queue = deque()
        self.w_queue = deque()
        self.writes = []
        self.reads = []
        self.r_burst = None
        self.driven_b = None
        for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
            self.sig[name].value = 0

    # ------------------------------------------------------------------------
    # Memory
    # ------------------------------------------------------------------------

    def read_bytes(self, address, length):
        return bytes(self.mem.get(address + i, 0) for i in range(length))

    def write_bytes(self, address, data):
        for i, byte in enumerate(data):
            self.mem[address + i] = byte

    # ------------------------------------------------------------------------
    # Clock loop
    # ------------------------------------------------------------------------

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if not int(self.dut.rst_n.value):
                self.clear()
                continue
            self.cycle += 1
            self.sample()
            self.drive()

    def sample(self):
        sig = self.sig
        if int(sig["awvalid"].value) and int(sig["awready"].value):
            burst = dict(id=int(sig["awid"].value), addr=int(sig["awaddr"].value),
                         len=int(sig["awlen"].value), size=int(sig["awsize"].value),
                         burst=int(sig["awburst"].value), beats=0, resp=OKAY)
            assert burst["burst"] == 1, "write burst type is not INCR"
            self.aw_queue.append(burst)
            self.aw_log.append(burst)
        if int(sig["wvalid"].value) and int(sig["wready"].value):
            self.w_queue.append((int(sig["wdata"].value), int(sig["wstrb"].value),
                                 int(sig["wlast"].value)))
        if int(sig["arvalid"].value) and int(sig["arready"].value):
            burst = dict(id=int(sig["arid"].value), addr=int(sig["araddr"].value),
                         len=int(sig["arlen"].value), size=int(sig["arsize"].value),
                         burst=int(sig["arburst"].value), beat=0)
            assert burst["burst"] == 1, "read burst type is not INCR"
            burst["resp"] = self.error_for("read", burst["addr"])
            burst["due"] = self.cycle + self.random.randint(*self.latency)
            self.reads.append(burst)
            self.ar_log.append(burst)
            self.max_reads = max(self.max_reads, len(self.reads))
        if self.driven_b is not None and int(sig["bready"].value):
            self.writes.remove(self.driven_b)
            self.driven_b = None
        if self.r_burst is not None and int(sig["rvalid"].value) and int(sig["rready"].value):
            self.r_burst["beat"] += 1
            if self.r_burst["beat"] > self.r_burst["len"]:
                self.reads.remove(self.r_burst)
                self.r_burst = None
        self.match_writes()

    def match_writes(self):
        while self.aw_queue and self.w_queue:
            burst = self.aw_queue[0]
            data, strobe, last = self.w_queue.popleft()
            index = burst["beats"]
            assert bool(last) == (index == burst["len"]), \
                f"wlast {last} on beat {index} of a burst of {burst['len'] + 1}"
            address = (burst["addr"] & ~((1 << burst["size"]) - 1)) + (index << burst["size"])
            lane = address % self.beat_bytes
            lanes = ((1 << (1 << burst["size"])) - 1) << lane
            assert strobe & ~lanes == 0, f"strobes {strobe:#x} outside lanes {lanes:#x}"
            resp = self.error_for("write", burst["addr"])
            burst["resp"] = max(burst["resp"], resp)
            if resp == OKAY:
                base = address - lane
                payload = data.to_bytes(self.beat_bytes, "little")
                for byte in range(self.beat_bytes):
                    if (strobe >> byte) & 1:
                        self.mem[base + byte] = payload[byte]
            burst["beats"] += 1
            if index == burst["len"]:
                self.aw_queue.popleft()
                burst["due"] = self.cycle + self.random.randint(*self.latency)
                self.writes.append(burst)

    def eligible(self, pending):
        """The oldest due burst of each ID, in a random order of IDs."""
        seen = set()
        ready = []
        for burst in pending:
            if burst["id"] in seen:
                continue
            seen.add(burst["id"])
            if burst["due"] <= self.cycle:
                ready.append(burst)
        self.random.shuffle(ready)
        return ready

    def drive(self):
        sig = self.sig
        chance = self.ready_chance
        for name in ("awready", "wready", "arready"):
            sig[name].value = int(self.random.random() < chance)

        if self.driven_b is None:
            ready = self.eligible(self.writes)
            if ready and self.random.random() < self.valid_chance:
                self.driven_b = ready[0]
                sig["bid"].value = self.driven_b["id"]
                sig["bresp"].value = self.driven_b["resp"]
        sig["bvalid"].value = int(self.driven_b is not None)

        if self.r_burst is None:
            ready = self.eligible(self.reads)
            if ready:
                self.r_burst = ready[0]
        if self.r_burst is not None and self.random.random() < self.valid_chance:
            burst = self.r_burst
            address = (burst["addr"] & ~((1 << burst["size"]) - 1)) + (burst["beat"] << burst["size"])
            lane = address % self.beat_bytes
            chunk = self.read_bytes(address, 1 << burst["size"])
            sig["rid"].value = burst["id"]
            sig["rdata"].value = int.from_bytes(chunk, "little") << (8 * lane)
            sig["rresp"].value = burst["resp"]
            sig["rlast"].value = int(burst["beat"] == burst["len"])
            sig["rvalid"].value = 1
        else:
            sig["rvalid"].value = 0
