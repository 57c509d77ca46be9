# ============================================================================
# bench.py
# Top-level bench: memory, ports, registers and scoreboard
# ============================================================================

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer as SimTimer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from axi_memory import LatencyMemory
from streams import PortStreams
from utm_model import formats as fmt
from utm_model import Command, Geometry, TimeBase, UtmModel

import utm_coverage as coverage

LEAF_BASE = 0x01_0000_0000
RING_REGION = 0x02_0000_0000
RING_SPAN = 0x100_0000
PROD_REGION = 0x03_0000_0000

OKAY = 0
SLVERR = 2
DECERR = 3
TRACE = bool(os.environ.get("UTM_TRACE"))

# UTM_FULL=1 runs the long sizes of the cases (make regress)
FULL = bool(os.environ.get("UTM_FULL"))


def size(ci, full):
    """A case's CI size, or its full size under UTM_FULL=1."""
    return full if FULL else ci


def expected_geometry():
    """Geometry named by the make target, if any."""
    text = os.environ.get("UTM_GEOMETRY")
    if not text:
        return None
    d, levels, ports, owners, cache_blocks = (int(value) for value in text.split(","))
    return Geometry(d, levels, ports, owners, cache_blocks)


class BenchError(AssertionError):
    pass


class Bench:
    """Everything around utm_top that a test drives or checks."""

    def __init__(self, dut, seed=1, read_latency=200, write_latency=200,
                 reads_in_flight=16, log=None):
        self.dut = dut
        self.seed = seed
        self.random = random.Random(seed)
        self.log = log or logging.getLogger("cocotb.bench")
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.cycle = 0
        self.cookie = 0
        self.errors = []
        self.geo = None
        self.model = None
        self.time = TimeBase(1)
        self.irq_clear_cycle = {}
        self.cons_handshakes = {}
        self.irq_level = 0
        self.irq_since_reset = False
        self.prescale = 1
        self.limit = None
        self.answers = {}
        self.response_listeners = []
        self.event_listeners = []
        self.check_counters = False
        self.leaf_writes = {}
        self.leaf_reads = {}
        self.irq_enable_cycle = -100

        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        self._drive_axil_idle()
        self.memory = LatencyMemory(dut, dut.clk, dut.rst_n, read_latency=read_latency,
                                    write_latency=write_latency,
                                    reads_in_flight=reads_in_flight, seed=seed)
        self.memory.on_write = self._memory_write
        self.memory.on_bresp = self._memory_bresp
        self.memory.on_read = self._memory_read
        self.memory.on_rresp = self._memory_rresp
        self.memory.on_violation = self.fail
        ports = len(dut.s_cmd_tvalid)
        self.streams = PortStreams(dut, dut.clk, dut.rst_n, ports, seed=seed)
        self.streams.on_accept = self._accepted
        self.streams.on_response = self._answered
        self.streams.on_violation = self.fail
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        for name in ("cocotb.utm_top.s_axil", "cocotb.utm_top"):
            logging.getLogger(name).setLevel(logging.WARNING)
        cocotb.start_soon(self._monitor())

    def _drive_axil_idle(self):
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(self.dut, f"s_axil_{name}").value = 0
        self.dut.s_axil_bready.value = 1
        self.dut.s_axil_rready.value = 1
        self.dut.s_cmd_tvalid.value = 0

    # ------------------------------------------------------------------------
    # Failures
    # ------------------------------------------------------------------------

    def fail(self, message):
        self.errors.append(message)
        self.log.error(message)
        raise BenchError(message)

    def check(self, condition, message):
        if not condition:
            self.fail(message)

    # ------------------------------------------------------------------------
    # Clock loop: cycle count, watchdog, interrupts, overdue timers
    # ------------------------------------------------------------------------

    async def _monitor(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            self.cycle += 1
            if self.limit is not None and self.cycle > self.limit:
                self.limit = None
                self.fail(f"watchdog: test still running at cycle {self.cycle}")
            if not int(self.dut.rst_n.value):
                self.irq_level = 0
                self.irq_clear_cycle.clear()
                self.cons_handshakes.clear()
                self.irq_since_reset = True
                continue

            # judge the level seen at the previous edge, after every monitor
            # has taken the handshakes of that edge
            level = self.irq_level
            self.irq_level = int(self.dut.irq_event.value)
            if self.model is None:
                # A test drops its model in the edge where it asserts reset,
                # so only a sample taken after that reset is judged here.
                if level and self.irq_since_reset:
                    self.fail(f"irq_event {level:#x} high at cycle {self.cycle}, after reset "
                              f"and before any owner was set up")
                continue
            self.irq_since_reset = False
            self._note_cons_handshake()
            if str(self.dut.irq_error.value) == "1" and self.cycle > self.irq_enable_cycle + 4:
                if not (self.model.irq_enable and self.model.irq_error_possible()):
                    self.fail(f"irq_error high at cycle {self.cycle} with IRQ_ENABLE "
                              f"{int(self.model.irq_enable)} and no memory error logged")
            if level:
                owner = 0
                bits = level
                while bits:
                    if bits & 1 and not self.model.irq_allowed(owner, self.cycle):
                        cleared = self.irq_clear_cycle.get(owner, -10)
                        if self.cycle > cleared + 2:
                            state = self.model.owners[owner]
                            self.fail(f"irq_event[{owner}] high at cycle {self.cycle} with "
                                      f"{state.wb_acked - state.irq_base} events counted "
                                      f"({state.issued} written, {len(state.completed)} answered, "
                                      f"index {state.wb_acked} written back, {state.consumed} consumed)")
                    bits >>= 1
                    owner += 1
            if self.cycle % 512 == 0 and self.time.known:
                self.model.check_overdue(self.cycle)

    def _note_cons_handshake(self):
        dut = self.dut
        if not (int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value)):
            return
        offset = int(dut.s_axil_awaddr.value) - fmt.OWNER_BASE
        owner, register = divmod(offset, fmt.OWNER_STRIDE)
        if offset >= 0 and register & ~3 == fmt.OWN_CONS_INDEX and owner < self.geo.owners:
            acked = self.model.owners[owner].wb_acked
            self.cons_handshakes.setdefault(owner, []).append((self.cycle, acked))

    def watchdog(self, cycles):
        self.limit = self.cycle + cycles

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # ------------------------------------------------------------------------
    # Reset and bring-up
    # ------------------------------------------------------------------------

    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        self.streams.flush()
        await ClockCycles(self.dut.clk, cycles)
        await SimTimer(2, unit="ns")
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        if TRACE:
            self.log.info("trace %d: reset released, irq_event %#x", self.cycle, int(self.dut.irq_event.value))

    async def bring_up(self, prescale=16, owners=None, quota=64, ring_log2=8,
                       moderation=0, port_mask=0xFF, zero=True, enable=True, reset=True):
        """Reset, check identity, wait for init, program owners and enable.

        Without reset, the caller has already released it.
        """
        if reset:
            await self.reset()
        geometry = await self.read_ok(fmt.REG_GEOMETRY)
        self.geo = Geometry.from_register(geometry)
        if zero:
            self.memory.zero(LEAF_BASE, self.geo.leaf_bytes)
        # the leaf base goes in first, during the initialization walk
        await self.write_ok(fmt.REG_LEAF_BASE_LO, LEAF_BASE & 0xFFFFFFFF)
        await self.write_ok(fmt.REG_LEAF_BASE_HI, LEAF_BASE >> 32)
        value = await self.read_ok(fmt.REG_ID)
        self.check(value == fmt.ID_VALUE, f"ID reads {value:#x}")
        wanted = expected_geometry()
        if wanted is not None:
            self.check(self.geo == wanted, f"GEOMETRY {self.geo}, build {wanted}")
        self.check(self.geo.ports == len(self.dut.s_cmd_tvalid), "GEOMETRY ports")
        self.model = UtmModel(self.geo, self.time, self.read_latency, self.write_latency,
                              log=self.log)
        # the lateness bound is stated for the memory's longest answer
        self.model.observed_latency = lambda: max(self.memory.max_read_latency,
                                                  self.memory.max_write_latency)
        await self.wait_init()
        owners = range(self.geo.owners) if owners is None else [o for o in owners if o < self.geo.owners]
        for owner in owners:
            await self.setup_owner(owner, quota=quota, ring_log2=ring_log2,
                                   moderation=moderation, port_mask=port_mask)
        await self.set_prescale(prescale)
        if enable:
            await self.write_ok(fmt.REG_CTRL, 1)

    async def wait_init(self, limit=400_000):
        start = self.cycle
        while True:
            status = await self.read_ok(fmt.REG_STATUS)
            if status & 1:
                return self.cycle - start
            self.check(self.cycle - start < limit, f"INIT_DONE not set after {limit} cycles")
            await ClockCycles(self.dut.clk, 64)

    async def setup_owner(self, owner, quota=64, ring_log2=8, moderation=0, port_mask=0xFF):
        ring = RING_REGION + owner * RING_SPAN
        prod = PROD_REGION + owner * 64
        await self.owner_write(owner, fmt.OWN_CTRL, 0, expect=True)
        await self.owner_write(owner, fmt.OWN_RING_BASE_LO, ring & 0xFFFFFFFF, expect=True)
        await self.owner_write(owner, fmt.OWN_RING_BASE_HI, ring >> 32, expect=True)
        if quota > (1 << ring_log2):
            quota = 1 << ring_log2
        state = self.model.owners[owner]
        if state.quota > (1 << ring_log2):
            await self.owner_write(owner, fmt.OWN_QUOTA, quota, expect=True)
        await self.owner_write(owner, fmt.OWN_RING_SIZE, ring_log2, expect=True)
        await self.owner_write(owner, fmt.OWN_PROD_ADDR_LO, prod & 0xFFFFFFFF, expect=True)
        await self.owner_write(owner, fmt.OWN_PROD_ADDR_HI, prod >> 32, expect=True)
        await self.owner_write(owner, fmt.OWN_QUOTA, quota, expect=True)
        await self.owner_write(owner, fmt.OWN_MODERATION, moderation, expect=True)
        await self.owner_write(owner, fmt.OWN_CTRL, (port_mask << 8) | 1, expect=True)

    async def set_prescale(self, prescale):
        await self.write_ok(fmt.REG_PRESCALE, prescale)
        self.prescale = prescale
        self.time.restart(prescale, self.cycle - 8, self.cycle)
        await self.calibrate()

    async def _sample_now(self):
        before = self.cycle
        value = await self.read_ok(fmt.REG_NOW)
        return (before - 1, self.cycle + 1, value)

    async def calibrate(self):
        """Bracket now by reading NOW on both sides of a tick."""
        reads = [await self._sample_now()]
        period = self.prescale
        if period:
            # a long period is first crossed coarsely, then the next tick closely
            if period > 16:
                while reads[-1][2] == reads[0][2]:
                    await ClockCycles(self.dut.clk, period // 8)
                    reads.append(await self._sample_now())
                target = reads[-2][0] + period - 8
                if self.cycle < target:
                    await ClockCycles(self.dut.clk, target - self.cycle)
                reads = reads[-1:] + [await self._sample_now()]
            while reads[-1][2] == reads[0][2]:
                reads.append(await self._sample_now())
            reads.append(await self._sample_now())
        width = self.time.calibrate(reads)
        self.log.info("time base: prescale %d, tick known within %d cycles", period, width)

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------

    async def read(self, address):
        result = await self.axil.read(address, 4)
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write(self, address, value):
        result = await self.axil.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        resp = int(result.resp)
        if self.model is not None and resp == OKAY:
            if address == fmt.REG_CTRL:
                self.model.enable = bool(value & 1)
            elif address == fmt.REG_IRQ_ENABLE:
                self.model.irq_enable = bool(value & 1)
                self.irq_enable_cycle = self.cycle
        return resp

    async def read_ok(self, address):
        value, resp = await self.read(address)
        self.check(resp == OKAY, f"read of {address:#06x} answered {resp}")
        return value

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        self.check(resp == OKAY, f"write of {value:#x} to {address:#06x} answered {resp}")

    async def owner_write(self, owner, offset, value, expect=None):
        """Write an owner register; the model says whether it is refused."""
        state = self.model.owners[owner]
        acked = state.wb_acked
        issued = self.cycle
        if offset == fmt.OWN_CONS_INDEX:
            state.shadow = state.count
        if offset == fmt.OWN_QUOTA:
            state.quota_shadow = state.quota
        accepted = self.model.owner_write(owner, offset, value)
        if expect is not None:
            self.check(accepted == expect,
                       f"bench: owner {owner} register {offset:#x} value {value:#x} "
                       f"{'refused' if not accepted else 'accepted'} by the model")
        if TRACE:
            self.log.info("trace %d: owner %d register %#x <- %#x", self.cycle, owner, offset, value)
        resp = await self.write(fmt.owner_reg(owner, offset), value)
        self.check(resp == (OKAY if accepted else SLVERR),
                   f"owner {owner} register {offset:#04x} write {value:#x} answered {resp}, "
                   f"expected {'OKAY' if accepted else 'SLVERR'}")
        state.shadow = None
        state.quota_shadow = None
        if accepted and offset in (fmt.OWN_RING_BASE_LO, fmt.OWN_RING_BASE_HI, fmt.OWN_RING_SIZE,
                                   fmt.OWN_PROD_ADDR_LO, fmt.OWN_PROD_ADDR_HI):
            self.memory.write(state.prod_addr, bytes(4))
        if offset == fmt.OWN_CONS_INDEX:
            # the count at the address handshake, or at the call if the
            # handshake was not seen
            seen = [item for item in self.cons_handshakes.pop(owner, []) if item[0] >= issued]
            if seen:
                acked = max(acked, seen[0][1])
        if accepted and offset == fmt.OWN_CONS_INDEX:
            self.model.irq_clear(owner, acked)
            self.irq_clear_cycle[owner] = self.cycle
        return accepted

    async def owner_read(self, owner, offset):
        return await self.read_ok(fmt.owner_reg(owner, offset))

    # ------------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------------

    def next_cookie(self):
        self.cookie = (self.cookie + 1) & 0xFFFF
        return self.cookie

    def send(self, port, opcode, owner=0, handle=0, duration=0, tag=0, reserved=0, cookie=None):
        if cookie is None:
            cookie = self.next_cookie()
        cmd = Command(opcode, owner, cookie, handle, duration, tag, reserved)
        self.streams.send(port, cmd.encode())
        return cmd

    def _accepted(self, port, beat, cycle):
        if self.model is None:
            self.fail(f"port {port}: command accepted at cycle {cycle}, before ENABLE was set "
                      f"after reset")
        entry = self.model.accept(port, beat, cycle)
        if TRACE:
            self.log.info("trace %d: port %d accepts %s", cycle, port, entry.cmd)
        coverage.corners.accepted(self, entry)

    def _answered(self, port, beat, cycle):
        entry = self.model.pending[port][0] if self.model.pending[port] else None
        rsp = self.model.response(port, beat, cycle)
        if TRACE:
            self.log.info("trace %d: port %d answers %s", cycle, port, rsp)
        if entry is not None and rsp is not None:
            coverage.sample_response(entry.cmd.opcode, rsp.status, port)
            coverage.corners.answered(self, entry, rsp)
            self.answers[(port, rsp.cookie)] = (rsp, entry.cycle, cycle)
            for listener in self.response_listeners:
                listener(port, entry.cmd, rsp, entry.cycle, cycle)

    async def call(self, port, opcode, owner=0, handle=0, duration=0, tag=0, limit=50_000, **fields):
        """Send one command and wait for its response."""
        cmd = self.send(port, opcode, owner, handle, duration, tag, **fields)
        key = (port, cmd.cookie)
        self.answers.pop(key, None)
        start = self.cycle
        while key not in self.answers:
            self.check(self.cycle - start < limit, f"no response to {cmd} after {limit} cycles")
            await RisingEdge(self.dut.clk)
        return self.answers.pop(key)[0]

    async def expect(self, port, opcode, status, owner=0, handle=0, duration=0, tag=0, **fields):
        rsp = await self.call(port, opcode, owner, handle, duration, tag, **fields)
        self.check(rsp.status == status,
                   f"{fmt.OPCODE_NAMES.get(opcode, opcode)} owner {owner} handle {handle:#x} "
                   f"duration {duration}: {fmt.STATUS_NAMES.get(rsp.status, rsp.status)}, "
                   f"expected {fmt.STATUS_NAMES[status]}")
        return rsp

    def live_handles(self, owner=None):
        return [timer.handle for timer in self.model.live.values()
                if owner is None or timer.owner == owner]

    def in_flight(self):
        return self.streams.queued() + self.model.pending_count()

    async def drain(self, limit=200_000):
        """Wait until every queued command has its response."""
        start = self.cycle
        while self.in_flight():
            self.check(self.cycle - start < limit,
                       f"{self.in_flight()} commands unanswered after {limit} cycles")
            await ClockCycles(self.dut.clk, 16)

    # ------------------------------------------------------------------------
    # Memory traffic
    # ------------------------------------------------------------------------

    def _ring_owner(self, address):
        if not RING_REGION <= address < RING_REGION + RING_SPAN * 64:
            return None
        owner = (address - RING_REGION) // RING_SPAN
        if owner >= self.geo.owners:
            return None
        state = self.model.owners[owner]
        if state.ring_base <= address < state.ring_base + state.size * 16:
            return owner
        return None

    def _prod_owner(self, address):
        if not PROD_REGION <= address < PROD_REGION + 64 * 64:
            return None
        owner = (address - PROD_REGION) // 64
        if owner < self.geo.owners and self.model.owners[owner].prod_addr == address:
            return owner
        return None

    def _leaf_block(self, burst, kind):
        block_bytes = self.geo.block_bytes
        if not LEAF_BASE <= burst.addr < LEAF_BASE + self.geo.leaf_bytes:
            return None
        offset = burst.addr - LEAF_BASE
        size = 6 if block_bytes >= 64 else block_bytes.bit_length() - 1
        length = max(block_bytes // 64, 1) - 1
        self.check(offset % block_bytes == 0 and burst.size == size and burst.len == length,
                   f"leaf {kind} at {burst.addr:#x}: len {burst.len} size {burst.size}, "
                   f"expected one burst of the {block_bytes}-byte block")
        return offset // block_bytes

    def _memory_read(self, burst):
        if self.model is None:
            return
        block = self._leaf_block(burst, "read")
        if TRACE:
            self.log.info("trace %d: read of block %s", burst.cycle, block)
        self.check(block is not None, f"read outside the leaf region at {burst.addr:#x}")
        self.leaf_reads[block] = burst.cycle
        coverage.corners.read_started(block)
        self.model.block_read(block, burst.cycle)

    def _memory_rresp(self, burst, cycle):
        if self.model is None:
            return
        block = self._leaf_block(burst, "read")
        if block is not None:
            self.model.block_read_done(block, burst.addr, burst.resp == OKAY, cycle)
            coverage.corners.read_done(self, block, burst.resp == OKAY)

    def _memory_write(self, burst):
        if self.model is None:
            return
        if TRACE:
            self.log.info("trace %d: write at %#x (address %d, data %d)", self.cycle, burst.addr,
                          burst.cycle, burst.data_cycle)
        cycle = min(burst.cycle, burst.data_cycle)
        lane = burst.addr % 64
        block = self._leaf_block(burst, "write")
        if block is not None:
            for index, (data, strobe) in enumerate(burst.beats):
                beat_address = burst.beat_address(index)
                payload = data.to_bytes(64, "little")
                for entry in range(8):
                    bits = (strobe >> (entry * 8)) & 0xFF
                    self.check(bits in (0, 0xFF),
                               f"leaf write at {burst.addr:#x}: strobes {strobe:#x} split an entry")
                    if bits:
                        address = (beat_address & ~63) + entry * 8
                        slot = (address - LEAF_BASE) // 8
                        self.model.leaf_entry_written(slot, payload[entry * 8:entry * 8 + 8])
            burst.kind = ("leaf", block)
            return
        owner = self._ring_owner(burst.addr)
        if owner is not None:
            data, strobe = burst.beats[0]
            self.check(burst.len == 0 and burst.size == 4 and strobe == 0xFFFF << lane,
                       f"event write at {burst.addr:#x}: len {burst.len} size {burst.size} "
                       f"strobes {strobe:#x}")
            payload = (data >> (8 * lane)).to_bytes(64, "little")[:16]
            if TRACE:
                self.log.info("trace %d: event %s", cycle, fmt.Event.decode(payload))
            event = self.model.event_write(owner, burst.addr, payload, cycle)
            burst.kind = ("event", owner, event.status == fmt.EXPIRED)
            for listener in self.event_listeners:
                listener(owner, fmt.Event.decode(payload), cycle)
            coverage.sample_event(owner, self.model.lateness[-1] if self.model.lateness else 0)
            coverage.corners.event(fmt.Event.decode(payload))
            return
        owner = self._prod_owner(burst.addr)
        if owner is not None:
            data, strobe = burst.beats[0]
            shape = burst.len == 0 and burst.size == 2 and strobe == 0xF << lane
            value = (data >> (8 * lane)) & 0xFFFFFFFF
            burst.kind = ("prod", owner)
            self.model.prod_write(owner, value, shape, burst.cycle)
            return
        self.fail(f"write to {burst.addr:#x} outside the leaf region, rings and producer indices")

    def _memory_bresp(self, burst, cycle):
        kind = getattr(burst, "kind", None)
        if TRACE:
            self.log.info("trace %d: write response %s at %#x (issued %d)", cycle, kind, burst.addr, burst.cycle)
        if kind is None or self.model is None:
            return
        ok = burst.resp == OKAY
        if kind[0] == "event":
            self.model.event_done(kind[1], cycle, ok, kind[2])
            if not ok:
                self.model.ring_error(kind[1], 3, burst.addr, cycle)
        elif kind[0] == "prod":
            self.model.prod_done(kind[1], cycle, ok)
            if not ok:
                self.model.ring_error(kind[1], 4, burst.addr, cycle)
        elif kind[0] == "leaf":
            self.leaf_writes[kind[1]] = cycle
            if not ok:
                self.model.writeback_error(kind[1], burst.addr, cycle)

    def read_leaf_block(self, block):
        return self.memory.read(LEAF_BASE + block * self.geo.block_bytes, self.geo.block_bytes)

    def cached_lines(self):
        """{block: image} of the valid leaf cache lines, read through the
        simulation-only view bound into utm_top (utm_lcache_view)."""
        geo = self.geo
        view = self.dut.u_lcache_view
        block_bits = (geo.levels - 1) * (geo.d.bit_length() - 1)
        row_bits = 64 * geo.d
        valid = str(view.view_line_valid.value)[::-1]
        blocks = str(view.view_line_block.value)[::-1]
        rows = str(view.view_line_data.value)[::-1]
        lines = {}
        for line in range(geo.cache_blocks):
            if valid[line] != "1":
                continue
            block = int(blocks[line * block_bits:(line + 1) * block_bits][::-1], 2)
            row = rows[line * row_bits:(line + 1) * row_bits][::-1]
            self.check(set(row) <= {"0", "1"}, f"cache line {line} of block {block} holds {row[:16]}...")
            self.check(block not in lines, f"block {block} valid in two cache lines")
            lines[block] = int(row, 2).to_bytes(geo.block_bytes, "little")
        return lines

    # ------------------------------------------------------------------------
    # Software side of the rings
    # ------------------------------------------------------------------------

    def written_back(self, owner):
        state = self.model.owners[owner]
        return self.memory.read(state.prod_addr, 4)

    async def consume(self, owner, count=None):
        """Read the producer index in memory and consume up to it."""
        state = self.model.owners[owner]
        prod = int.from_bytes(self.written_back(owner), "little") % state.modulus
        target = prod
        if count is not None:
            ahead = (prod - state.consumed) % state.modulus
            target = (state.consumed + min(count, ahead)) % state.modulus
        if target == state.consumed % state.modulus:
            return 0
        before = state.consumed
        await self.owner_write(owner, fmt.OWN_CONS_INDEX, target, expect=True)
        return state.consumed - before

    async def consume_all(self):
        for owner in range(self.geo.owners):
            if self.model.owners[owner].unconsumed:
                await self.consume(owner)

    # ------------------------------------------------------------------------
    # Quiescence
    # ------------------------------------------------------------------------

    async def expire_all(self, limit=400_000, consume=True):
        """Wait until every live timer has its event."""
        start = self.cycle
        while self.model.live or self.in_flight():
            self.check(self.cycle - start < limit,
                       f"{len(self.model.live)} timers still live after {limit} cycles")
            await ClockCycles(self.dut.clk, 32)
            if consume:
                await self.consume_all()

    def busy(self):
        if self.in_flight() or self.memory.outstanding():
            return True
        if not self.model.rings_settled():
            return True
        return any(self.model.owners[timer.owner].failed_at is None
                   for timer in self.model.due_timers(self.cycle))

    async def settle(self, limit, settle, consume):
        start = self.cycle
        quiet = 0
        while quiet < settle:
            await ClockCycles(self.dut.clk, 8)
            if consume:
                await self.consume_all()
            quiet = 0 if self.busy() else quiet + 8
            if self.cycle - start > limit:
                due = [hex(timer.handle) for timer in self.model.due_timers(self.cycle)][:8]
                self.fail(f"not quiescent after {limit} cycles: {self.in_flight()} commands, "
                          f"memory busy {self.memory.outstanding()}, due timers {due}")

    async def quiesce(self, limit=300_000, settle=64, consume=True):
        """Wait for nothing in flight, hold time, then check every account.

        Time is held while the registers are read, so that no timer falls
        due between the reads, and runs again afterwards.
        """
        await self.settle(limit, settle, consume)
        prescale = self.prescale
        if prescale:
            await self.set_prescale(0)
            await self.settle(limit, settle, consume)
        self.model.check_quiescent(self.cycle)
        await self.check_accounts()
        if prescale:
            await self.set_prescale(prescale)

    async def check_accounts(self, leaf=True):
        model = self.model
        for owner in range(self.geo.owners):
            state = model.owners[owner]
            if not (state.issued or state.live or state.consumed or state.start_ok
                    or state.failed_at is not None or state.error_base != (0, 0)):
                continue
            count = await self.owner_read(owner, fmt.OWN_COUNT)
            prod = await self.owner_read(owner, fmt.OWN_PROD_INDEX)
            options = model.ring_options(owner)
            self.check(any(count == option[0] and prod == option[1] for option in options),
                       f"owner {owner}: COUNT {count} and PROD_INDEX {prod}, model "
                       f"{sorted((option[0], option[1]) for option in options)}")
            if self.check_counters:
                await self.check_owner_counters(owner, options, count, prod)
            memory = int.from_bytes(self.written_back(owner), "little")
            self.check(memory == model.prod_index(owner),
                       f"owner {owner}: producer index in memory {memory}, model {model.prod_index(owner)}")
            irq = (int(self.dut.irq_event.value) >> owner) & 1
            if model.irq_required(owner, self.cycle):
                self.check(irq, f"irq_event[{owner}] low with events counted")
        if self.check_counters:
            await self.check_error_log()
        slot = await self.read_ok(fmt.REG_ROOT_SLOT)
        deadline = await self.read_ok(fmt.REG_ROOT_DL)
        problem = model.root_check(slot >> 31, deadline, slot & 0xFFFFF)
        self.check(problem is None, f"ROOT_DL and ROOT_SLOT: {problem}")
        if leaf:
            self.check_leaf()

    async def check_owner_counters(self, owner, options, count, prod):
        state = self.model.owners[owner]
        values = {}
        for name, offset in (("START_COUNT", fmt.OWN_START_COUNT), ("STOP_COUNT", fmt.OWN_STOP_COUNT),
                             ("EXPIRE_COUNT", fmt.OWN_EXPIRE_COUNT), ("ERROR_COUNT", fmt.OWN_ERROR_COUNT)):
            values[name] = await self.owner_read(owner, offset)
        expected = {"START_COUNT": state.start_ok, "STOP_COUNT": state.stop_ok,
                    "EXPIRE_COUNT": state.expire_ok}
        for name, value in expected.items():
            self.check(values[name] == value & 0xFFFFFFFF,
                       f"owner {owner}: {name} {values[name]}, model {value}")
        errors = values["ERROR_COUNT"]
        self.check(any(count == option[0] and prod == option[1] and option[2] <= errors <= option[3]
                       for option in options),
                   f"owner {owner}: ERROR_COUNT {errors} with COUNT {count}, model "
                   f"{sorted(options)} (COUNT, PROD_INDEX, ERROR_COUNT range)")
        status = await self.owner_read(owner, fmt.OWN_RING_STATUS)
        if state.failed_at is not None:
            self.check(status & 1, f"owner {owner}: RING_STATUS {status:#x} after a ring write error")
        elif state.flushed_fenced is None:
            self.check(status == 0, f"owner {owner}: RING_STATUS {status:#x} with no ring write error")

    async def check_error_log(self):
        """ERR_INFO, ERR_ADDR, ERR_COUNT, IRQ_STATUS and irq_error against the model."""
        info = await self.read_ok(fmt.REG_ERR_INFO)
        low = await self.read_ok(fmt.REG_ERR_ADDR_LO)
        high = await self.read_ok(fmt.REG_ERR_ADDR_HI)
        status = await self.read_ok(fmt.REG_IRQ_STATUS)
        count = await self.read_ok(fmt.REG_ERR_COUNT)
        self.check(count == self.model.error_count(),
                   f"ERR_COUNT {count}, model {self.model.error_count()} memory errors")
        seen = (info, low, high, status)
        options = self.model.error_log_options()
        masked = set()
        for option in options:
            # the owner field has no meaning where the owner is not known
            info_mask = 0xFFFFFFFF if option[0] & (1 << 16) else ~(0x3F << 8) & 0xFFFFFFFF
            masked.add((option[0] & info_mask, option[1], option[2], option[3], info_mask))
        self.check(any((info & mask, low, high, status) == (a, b, c, d)
                       for a, b, c, d, mask in masked),
                   f"error log (ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI, IRQ_STATUS) "
                   f"{tuple(hex(value) for value in seen)}, model "
                   f"{[tuple(hex(value) for value in option) for option in sorted(options)]}")
        pin = 1 if str(self.dut.irq_error.value) == "1" else 0
        self.check(pin == (status & 1 & int(self.model.irq_enable)),
                   f"irq_error {pin} with IRQ_STATUS {status:#x} and IRQ_ENABLE {int(self.model.irq_enable)}")

    # ------------------------------------------------------------------------
    # Fences, error log and sweeps
    # ------------------------------------------------------------------------

    def block_address(self, block):
        return LEAF_BASE + block * self.geo.block_bytes

    def inject_block(self, kind, block, resp=SLVERR, count=1):
        address = self.block_address(block)
        return self.memory.inject(kind, resp, address, address + self.geo.block_bytes, count)

    async def fence_clear(self, block):
        """Write FENCE_CLEAR; returns whether the model had the block fenced."""
        fenced = self.model.fence_clear_issued(block, self.cycle)
        resp = await self.write(fmt.REG_FENCE_CLEAR, block)
        self.check(resp == OKAY, f"FENCE_CLEAR of block {block} answered {resp}")
        self.model.fence_clear_entered(block, self.cycle)
        return fenced

    def zero_block(self, block):
        self.memory.zero(self.block_address(block), self.geo.block_bytes)
        self.model.block_zeroed(block)

    async def clear_irq_error(self):
        first = self.cycle
        await self.write_ok(fmt.REG_IRQ_STATUS, 1)
        self.model.irq_error_cleared(first, self.cycle)

    async def confirm_disabled(self, owner):
        """Read OWNER_CTRL of an owner whose ring failed; its enable must be clear."""
        first = self.cycle
        value = await self.owner_read(owner, fmt.OWN_CTRL)
        self.check(not value & 1, f"owner {owner}: OWNER_CTRL {value:#x} still enabled after a "
                                  f"ring write error")
        self.model.ring_disable_seen(owner, first)

    async def sweep(self, value):
        """Write SWEEP_CTRL; the model says whether it is accepted."""
        expected = self.model.sweep_expected(value)
        resp = await self.write(fmt.REG_SWEEP_CTRL, value)
        accepted = resp == OKAY
        self.check(resp in (OKAY, SLVERR), f"SWEEP_CTRL write answered {resp}")
        if expected != "either":
            self.check(accepted == (expected == "accept"),
                       f"SWEEP_CTRL write of {value:#x} {'accepted' if accepted else 'refused'}, "
                       f"model {expected}")
        if accepted:
            self.model.sweep_started(value, self.cycle)
        return accepted

    async def wait_sweep(self, limit=300_000):
        start = self.cycle
        while True:
            first = self.cycle
            status = await self.read_ok(fmt.REG_SWEEP_STATUS)
            if not status & 1:
                break
            self.check(self.cycle - start < limit, f"SWEEP_STATUS busy after {limit} cycles")
            await self.cycles(32)
        kept = self.model.sweep_idle(first)
        if kept is not None:
            self.check(status >> 8 == kept,
                       f"SWEEP_STATUS {status:#x} after a flush, model keeps {kept} fenced timers")
            owner = self.model.sweep["owner"]
            self.memory.write(self.model.owners[owner].prod_addr, bytes(4))
        return status

    async def write_now(self, value):
        """Write NOW; the model says whether it must be accepted."""
        first = self.cycle
        resp = await self.write(fmt.REG_NOW, value)
        expected = self.model.now_write_expected(first, self.cycle)
        accepted = resp == OKAY
        self.check(resp in (OKAY, SLVERR), f"NOW write answered {resp}")
        if expected != "either":
            self.check(accepted == (expected == "accept"),
                       f"NOW write at cycle {first} {'accepted' if accepted else 'refused'}, "
                       f"model {expected}")
        if accepted:
            self.time.restart(self.prescale, first, self.cycle, value)
            await self.calibrate()
        return accepted

    def check_leaf(self):
        geo = self.geo
        blocks = set()
        for page in self.memory.mem.segs:
            if LEAF_BASE <= page < LEAF_BASE + geo.leaf_bytes:
                first = (page - LEAF_BASE) // geo.block_bytes
                blocks.update(range(first, first + max(4096 // geo.block_bytes, 1)))
        for slot in self.model.slot_gen:
            blocks.add(slot // geo.d)

        # a valid cache line holds the block as the design sees it
        cached = self.cached_lines()
        blocks.update(cached)

        def read_block(block):
            return cached[block] if block in cached else self.read_leaf_block(block)

        bad = self.model.leaf_mismatches(read_block, sorted(blocks))
        for block, problems in bad[:4]:
            where = "cached" if block in cached else "memory"
            self.log.info("leaf block %d differs (%s): %s", block, where, "; ".join(problems[:3]))
        self.check(not bad, f"{len(bad)} leaf blocks disagree with the model: {bad[:2]}")

    def finish(self):
        if self.model is not None:
            self.check(not self.model.errors, f"model errors: {self.model.errors[:3]}")
        self.check(not self.errors, f"bench errors: {self.errors[:3]}")
