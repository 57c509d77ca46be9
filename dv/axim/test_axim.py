# ============================================================================
# test_axim.py
# Directed tests of the memory master
# ============================================================================

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRam

from axim_slave import DECERR, OKAY, SLVERR, ReorderMemory
import watchdog

WATCHDOG_CYCLES = 200_000

D = int(os.environ.get("UTM_D", "32"))
BEAT = 64
ID_BITS = 5
ADDR_BITS = 40
DATA_BITS = 512
WID_EVENT = 16
WID_PROD = 17
MSHRS = 16
WB_ENTRIES = 16
BLOCK_BYTES = 8 * D
BLOCK_BEATS = max(1, BLOCK_BYTES // BEAT)
BLOCK_SIZE = 6 if BLOCK_BYTES >= BEAT else (BLOCK_BYTES.bit_length() - 1)


# ----------------------------------------------------------------------------
# Payload packing (utm_pkg structs, first field most significant)
# ----------------------------------------------------------------------------

def pack_addr(ident, address, length, size):
    return (ident << (ADDR_BITS + 11)) | (address << 11) | (length << 3) | size


def pack_wbeat(data, strobe, last):
    return (data << 65) | (strobe << 1) | last


def unpack_rbeat(value):
    return dict(id=value >> (DATA_BITS + 3), data=(value >> 3) & ((1 << DATA_BITS) - 1),
                resp=(value >> 1) & 3, last=value & 1)


def unpack_bresp(value):
    return dict(id=value >> 2, resp=value & 3)


# ----------------------------------------------------------------------------
# Client side
# ----------------------------------------------------------------------------

class Source:
    """Drives one valid/ready channel from a queue, with random gaps."""

    def __init__(self, dut, valid, ready, data, rng):
        self.dut = dut
        self.valid = getattr(dut, valid)
        self.ready = getattr(dut, ready)
        self.data = getattr(dut, data)
        self.random = rng
        self.gap = 0.0
        self.queue = deque()
        self.busy = False
        self.taken = []
        self.valid.value = 0
        cocotb.start_soon(self.run())

    def flush(self):
        self.queue.clear()
        self.busy = False
        self.valid.value = 0

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if not int(self.dut.rst_n.value):
                self.busy = False
                self.valid.value = 0
                continue
            if self.busy and int(self.ready.value):
                self.taken.append(self.queue.popleft())
                self.busy = False
            if not self.busy and self.queue and self.random.random() >= self.gap:
                self.data.value = self.queue[0]
                self.busy = True
            self.valid.value = int(self.busy)


class Sink:
    """Collects a valid-only channel."""

    def __init__(self, dut, valid, data, unpack):
        self.dut = dut
        self.valid = getattr(dut, valid)
        self.data = getattr(dut, data)
        self.unpack = unpack
        self.items = []
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if int(self.dut.rst_n.value) and int(self.valid.value):
                self.items.append(self.unpack(int(self.data.value)))


class Tb:
    def __init__(self, dut, seed):
        self.dut = dut
        self.random = random.Random(seed)
        self.ar = Source(dut, "lcache_axim_ar_valid", "axim_lcache_ar_ready", "lcache_axim_ar",
                         self.random)
        self.lc_aw = Source(dut, "lcache_axim_aw_valid", "axim_lcache_aw_ready", "lcache_axim_aw",
                            self.random)
        self.lc_w = Source(dut, "lcache_axim_w_valid", "axim_lcache_w_ready", "lcache_axim_w",
                           self.random)
        self.ev_aw = Source(dut, "evq_axim_aw_valid", "axim_evq_aw_ready", "evq_axim_aw",
                            self.random)
        self.ev_w = Source(dut, "evq_axim_w_valid", "axim_evq_w_ready", "evq_axim_w",
                           self.random)
        self.r = Sink(dut, "axim_lcache_r_valid", "axim_lcache_r", unpack_rbeat)
        self.lc_b = Sink(dut, "axim_lcache_b_valid", "axim_lcache_b", unpack_bresp)
        self.ev_b = Sink(dut, "axim_evq_b_valid", "axim_evq_b", unpack_bresp)
        self.model = {}

    async def start(self):
        # a falling edge on the reset clears the random start state at once
        self.dut.rst_n.value = 1
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await Timer(1, unit="ns")
        await self.reset()

        # the clock's first edge comes before the reset and may sample the
        # random start state as a handshake
        for sink in (self.r, self.lc_b, self.ev_b):
            sink.items.clear()

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    def sources(self):
        return (self.ar, self.lc_aw, self.lc_w, self.ev_aw, self.ev_w)

    def set_gap(self, gap):
        for source in self.sources():
            source.gap = gap

    # model of memory as the master should leave it
    def model_write(self, address, data, strobe):
        base = address - address % BEAT
        for byte in range(BEAT):
            if (strobe >> byte) & 1:
                self.model[base + byte] = (data >> (8 * byte)) & 0xFF

    def model_read(self, address, length):
        return bytes(self.model.get(address + i, 0) for i in range(length))

    def writeback(self, ident, address, dense=False, error=False):
        """A leaf block writeback: one burst, strobes on random whole entries."""
        self.lc_aw.queue.append(pack_addr(ident, address, BLOCK_BEATS - 1, BLOCK_SIZE))
        for beat in range(BLOCK_BEATS):
            lane = (address + beat * BEAT) % BEAT
            data = self.random.getrandbits(DATA_BITS)
            strobe = 0
            for entry in range(min(BEAT, BLOCK_BYTES) // 8):
                if dense or self.random.random() < 0.6:
                    strobe |= 0xFF << (lane + 8 * entry)
            if not error:
                self.model_write(address + beat * BEAT, data, strobe)
            self.lc_w.queue.append(pack_wbeat(data, strobe, int(beat == BLOCK_BEATS - 1)))

    def event_write(self, ident, address, error=False):
        size = 4 if ident == WID_EVENT else 2
        nbytes = 1 << size
        lane = address % BEAT
        data = self.random.getrandbits(DATA_BITS)
        strobe = ((1 << nbytes) - 1) << lane
        if not error:
            self.model_write(address, data, strobe)
        self.ev_aw.queue.append(pack_addr(ident, address, 0, size))
        self.ev_w.queue.append(pack_wbeat(data, strobe, 1))

    def fill(self, ident, address):
        self.ar.queue.append(pack_addr(ident, address, BLOCK_BEATS - 1, BLOCK_SIZE))

    async def drain(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if not any(s.queue for s in self.sources()):
                break
        else:
            raise AssertionError("client queues did not drain")

    async def wait_items(self, sink, count, limit=20000):
        for _ in range(limit):
            if len(sink.items) >= count:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"expected {count} responses, got {len(sink.items)}")

    def check_fill(self, beats, address):
        """Beats of one read, compared with the model memory."""
        assert len(beats) == BLOCK_BEATS, f"{len(beats)} beats for a {BLOCK_BEATS}-beat fill"
        for index, beat in enumerate(beats):
            beat_address = address + index * (1 << BLOCK_SIZE)
            lane = beat_address % BEAT
            got = (beat["data"] >> (8 * lane)).to_bytes(BEAT, "little")[:1 << BLOCK_SIZE]
            want = self.model_read(beat_address, 1 << BLOCK_SIZE)
            assert got == want, f"fill at {beat_address:#x} beat {index} differs from memory"
            assert beat["last"] == int(index == BLOCK_BEATS - 1), "rlast on the wrong beat"

    def beats_by_id(self):
        grouped = {}
        for beat in self.r.items:
            grouped.setdefault(beat["id"], []).append(beat)
        return grouped


SPAN = max(BLOCK_BYTES, BEAT)


def block_address(index):
    return 0x10000 + index * 4 * SPAN


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_bursts_on_ram(dut):
    """Writebacks, event and producer writes, then fills, on AxiRam with pauses."""
    tb = Tb(dut, 1)
    ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                 size=1 << 20)
    await tb.start()

    def pause(chance):
        while True:
            yield int(tb.random.random() < chance)

    ram.write_if.aw_channel.set_pause_generator(pause(0.3))
    ram.write_if.w_channel.set_pause_generator(pause(0.3))
    ram.read_if.ar_channel.set_pause_generator(pause(0.3))
    tb.set_gap(0.2)

    for index in range(24):
        tb.writeback(index % WB_ENTRIES, block_address(index))
        tb.event_write(WID_EVENT, block_address(index) + 2 * SPAN + 16 * tb.random.randrange(4))
        tb.event_write(WID_PROD, block_address(index) + 3 * SPAN + 4 * tb.random.randrange(16))
    await tb.drain()
    await tb.wait_items(tb.lc_b, 24)
    await tb.wait_items(tb.ev_b, 48)
    assert all(b["resp"] == OKAY for b in tb.lc_b.items + tb.ev_b.items)
    assert sorted(b["id"] for b in tb.lc_b.items) == sorted(i % WB_ENTRIES for i in range(24))
    assert sorted(b["id"] for b in tb.ev_b.items) == [WID_EVENT] * 24 + [WID_PROD] * 24

    for index in range(24):
        address = block_address(index)
        assert ram.read(address, 4 * SPAN) == tb.model_read(address, 4 * SPAN), \
            f"memory at {address:#x} differs from the model"

    for index in range(16):
        tb.fill(index, block_address(index))
    await tb.drain()
    await tb.wait_items(tb.r, 16 * BLOCK_BEATS)
    grouped = tb.beats_by_id()
    for index in range(16):
        tb.check_fill(grouped[index], block_address(index))


@watchdog.test(WATCHDOG_CYCLES)
async def test_reads_out_of_order(dut):
    """16 fills in flight, answered out of order across IDs."""
    tb = Tb(dut, 2)
    mem = ReorderMemory(dut, seed=2, latency=(20, 200))
    await tb.start()
    for index in range(16):
        mem.write_bytes(block_address(index), tb.random.randbytes(SPAN))
        tb.model.update({block_address(index) + i: b for i, b in
                         enumerate(mem.read_bytes(block_address(index), SPAN))})
    for round_ in range(3):
        tb.r.items.clear()
        for index in range(16):
            tb.fill(index, block_address(index))
        await tb.drain()
        await tb.wait_items(tb.r, 16 * BLOCK_BEATS)
        grouped = tb.beats_by_id()
        for index in range(16):
            tb.check_fill(grouped[index], block_address(index))
        order = [beat["id"] for beat in tb.r.items if beat["last"]]
        assert order != sorted(order), "responses came back in issue order; test is void"
    assert mem.max_reads == 16, f"only {mem.max_reads} reads were in flight at once"


@watchdog.test(WATCHDOG_CYCLES)
async def test_interleaved_writers(dut):
    """Both write clients at once with back-pressure: no interleaved bursts, fair grants."""
    tb = Tb(dut, 3)
    mem = ReorderMemory(dut, seed=3, latency=(2, 60), ready_chance=0.5)
    await tb.start()
    count = 40
    for index in range(count):
        tb.writeback(index % WB_ENTRIES, block_address(index), dense=index % 3 == 0)
        tb.event_write(WID_EVENT, 0x80000 + 16 * index)
        if index % 2:
            tb.event_write(WID_PROD, 0x90000 + 4 * index)
    await tb.drain()
    await tb.wait_items(tb.lc_b, count)
    await tb.wait_items(tb.ev_b, count + count // 2)
    for address in list(tb.model):
        assert mem.mem.get(address, 0) == tb.model[address], f"byte {address:#x} differs"

    # While both clients had bursts queued, grants alternated
    sources = ["ev" if b["id"] >= WID_EVENT else "lc" for b in mem.aw_log]
    longest = max(len(run) for run in "".join("e" if s == "ev" else "l" for s in sources)
                  .replace("el", "e l").replace("le", "l e").split())
    assert longest <= count // 2 + 2, f"one client won {longest} grants in a row"
    assert sources[:8].count("lc") >= 3, f"grants not shared at the start: {sources[:8]}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_error_responses(dut):
    """SLVERR and DECERR reach the client that made the transfer."""
    tb = Tb(dut, 4)
    mem = ReorderMemory(dut, seed=4, latency=(2, 30))
    await tb.start()
    bad = {}
    for index in range(16):
        bad[block_address(index)] = [OKAY, SLVERR, DECERR][index % 3]
    mem.error_for = lambda kind, address: bad.get(address & ~0x3F, OKAY)

    for index in range(16):
        tb.fill(index, block_address(index))
        tb.writeback(index, block_address(index), error=bad[block_address(index)] != OKAY)
        ident = WID_EVENT if index % 2 else WID_PROD
        tb.event_write(ident, block_address(index), error=bad[block_address(index)] != OKAY)
    await tb.drain()
    await tb.wait_items(tb.r, 16 * BLOCK_BEATS)
    await tb.wait_items(tb.lc_b, 16)
    await tb.wait_items(tb.ev_b, 16)

    for beat in tb.r.items:
        assert beat["resp"] == bad[block_address(beat["id"])], f"read ID {beat['id']} response"
    for b in tb.lc_b.items:
        assert b["resp"] == bad[block_address(b["id"])], f"writeback ID {b['id']} response"
    want = sorted((WID_EVENT if i % 2 else WID_PROD, bad[block_address(i)]) for i in range(16))
    got = sorted((b["id"], b["resp"]) for b in tb.ev_b.items)
    assert got == want, f"event queue responses {got}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_in_traffic(dut):
    """Reset in mid-burst, then a clean run from the first cycle after it."""
    tb = Tb(dut, 5)
    mem = ReorderMemory(dut, seed=5, latency=(5, 80), ready_chance=0.6)
    await tb.start()
    for index in range(12):
        tb.fill(index, block_address(index))
        tb.writeback(index, block_address(index))
        tb.event_write(WID_EVENT, 0x80000 + 16 * index)
    await ClockCycles(dut.clk, 37)

    # Reset arrives between edges, in the middle of bursts
    await Timer(3, unit="ns")
    dut.rst_n.value = 0
    for source in tb.sources():
        source.flush()
    await Timer(1, unit="ns")
    for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_rready",
                 "m_axi_bready", "axim_lcache_r_valid", "axim_lcache_b_valid",
                 "axim_evq_b_valid"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await ClockCycles(dut.clk, 4)
    for name in ("axim_lcache_ar_ready", "axim_lcache_aw_ready", "axim_evq_aw_ready",
                 "axim_lcache_w_ready", "axim_evq_w_ready"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    tb.model.clear()
    mem.mem.clear()
    for sink in (tb.r, tb.lc_b, tb.ev_b):
        sink.items.clear()

    # requests wait from the first cycle after reset
    for index in range(8):
        tb.writeback(index, block_address(index), dense=True)
        tb.event_write(WID_PROD, 0x90000 + 4 * index)
    dut.rst_n.value = 1
    await tb.drain()
    await tb.wait_items(tb.lc_b, 8)
    await tb.wait_items(tb.ev_b, 8)
    for index in range(8):
        tb.fill(index, block_address(index))
    await tb.drain()
    await tb.wait_items(tb.r, 8 * BLOCK_BEATS)
    grouped = tb.beats_by_id()
    for index in range(8):
        tb.check_fill(grouped[index], block_address(index))
    for address in list(tb.model):
        assert mem.mem.get(address, 0) == tb.model[address], f"byte {address:#x} differs"
