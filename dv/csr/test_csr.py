# ============================================================================
# test_csr.py
# Directed tests of the register block
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from csr_model import (COUNT_BITS, COUNTER_REGS, ERR_EVENT, ERR_FILL, ERR_PROD, ERR_WRITEBACK,
                       GLOBAL_REGS, OKAY, OWNER_REGS, RING_IDX_BITS, RING_REGS, SLVERR, UNMAPPED,
                       CsrModel, Geometry, global_address, owner_address)
import watchdog

WATCHDOG_CYCLES = 200_000

RING_STATE_BITS = 2 * RING_IDX_BITS + 1
OWNER_BITS = 6
FENCED_BITS = 24


def pack_error(kind, address, known, owner):
    '''err_report_t: kind, address, owner known, owner.'''
    return ((kind << 40 | address) << 1 | known) << OWNER_BITS | owner


class CsrTb:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.geometry = Geometry()
        self.model = CsrModel(self.geometry)
        self.random = random.Random(seed)
        self.forwarded = []
        self.ring_resets = []
        self.now_writes = []
        self.cons_delay = (0, 3)
        self.fence_delay = (0, 3)
        self.fences = []
        self.sweep_starts = []
        self.error_rate = 0.0
        self.stat_rate = 0.0
        self.stat_owners = None
        self.start_burst = []
        self.clear_pending = False
        self.clears_seen = 0
        self.clear_with_error = 0
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.evq_csr_cons_ready.value = 0
        dut.evq_csr_cons_refused.value = 0
        dut.order_csr_fence_ready.value = 0
        dut.evq_csr_ring_fail.value = 0
        for name in ("lcache_csr_err", "evq_csr_err", "ingress_csr_stat", "evq_csr_stat"):
            getattr(dut, name + "_valid").value = 0
            getattr(dut, name).value = 0
        self.drive_inputs()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.event_queue())
        cocotb.start_soon(self.ring_reset_monitor())
        cocotb.start_soon(self.root_monitor())
        cocotb.start_soon(self.window())
        cocotb.start_soon(self.sweep_monitor())
        cocotb.start_soon(self.reports())

    def drive_inputs(self):
        dut = self.dut
        model = self.model
        dut.now.value = model.now
        valid, deadline, slot = model.root
        dut.root_min.value = (valid << (32 + self.geometry.slot_bits)) | \
            (deadline << self.geometry.slot_bits) | slot
        dut.init_done.value = model.init_done
        dut.root_csr_idle.value = model.root_idle
        dut.ingress_csr_idle.value = model.ingress_idle
        dut.sweep_csr_status.value = model.sweep_busy << FENCED_BITS | model.sweep_fenced
        dut.owner_count.value = sum(c << (COUNT_BITS * o) for o, c in enumerate(model.count))
        rings = 0
        for owner, ring in enumerate(model.rings):
            state = ring.prod << (RING_IDX_BITS + 1) | ring.cons << 1 | ring.failed
            rings |= state << (RING_STATE_BITS * owner)
        dut.evq_csr_ring.value = rings

    async def event_queue(self):
        """Answers forwarded consumer indices as the event queue would."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.evq_csr_cons_ready.value = 0
            if not int(dut.csr_evq_cons_valid.value):
                continue
            value = int(dut.csr_evq_cons.value)
            owner, index = value >> RING_IDX_BITS, value & ((1 << RING_IDX_BITS) - 1)
            for _ in range(self.random.randint(*self.cons_delay)):
                await RisingEdge(dut.clk)
                if int(dut.csr_evq_cons.value) != value:
                    raise AssertionError("consumer index changed while waiting")
            refused = self.model.consume(owner, index)
            self.forwarded.append((owner, index, refused))
            dut.evq_csr_cons_refused.value = int(refused)
            dut.evq_csr_cons_ready.value = 1
            await RisingEdge(dut.clk)
            dut.evq_csr_cons_ready.value = 0
            self.drive_inputs()

    async def window(self):
        '''Takes fence clears after a random delay, as the window would.'''
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.order_csr_fence_ready.value = 0
            if not int(dut.rst_n.value) or not int(dut.csr_order_fence_valid.value):
                continue
            value = int(dut.csr_order_fence.value)
            for _ in range(self.random.randint(*self.fence_delay)):
                await RisingEdge(dut.clk)
                if int(dut.csr_order_fence.value) != value or \
                        not int(dut.csr_order_fence_valid.value):
                    raise AssertionError("fence clear changed while waiting")
                if int(dut.s_axil_bvalid.value):
                    raise AssertionError("fence clear answered before the window took it")
            self.fences.append(value)
            dut.order_csr_fence_ready.value = 1
            await RisingEdge(dut.clk)
            dut.order_csr_fence_ready.value = 0

    async def sweep_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst_n.value) and int(dut.csr_sweep_start_valid.value):
                value = int(dut.csr_sweep_start.value)
                self.sweep_starts.append((value >> 2, (value >> 1) & 1, value & 1))

    def random_error(self, kinds):
        rnd = self.random
        kind = rnd.choice(kinds)
        known = int(kind in (ERR_EVENT, ERR_PROD))
        owner = rnd.randrange(self.geometry.owners) if known else 0
        return (kind, rnd.getrandbits(40), known, owner)

    async def reports(self):
        '''Drives error and counter reports at random. A cycle's errors reach
        the model two edges late, once the write response shows whether an
        IRQ_STATUS clear took effect in that cycle.'''
        dut = self.dut
        rnd = self.random
        held = []
        older = []
        bvalid_before = 0
        while True:
            await RisingEdge(dut.clk)
            # held are the reports of the cycle just ended, older those of
            # the cycle before, whose clear shows as a response rising now
            bvalid = int(dut.s_axil_bvalid.value)
            rose = bvalid and not bvalid_before
            bvalid_before = bvalid
            cleared = bool(rose and self.clear_pending)
            if cleared:
                self.clear_pending = False
                self.clears_seen += 1
                self.clear_with_error += int(bool(older))
            if older or cleared:
                self.model.errors(older, cleared)
            older = held
            held = []
            if not int(dut.rst_n.value):
                older = []
                continue

            # errors of this cycle
            lcache = evq = None
            if rnd.random() < self.error_rate:
                lcache = self.random_error((ERR_FILL, ERR_WRITEBACK))
            if rnd.random() < self.error_rate:
                evq = self.random_error((ERR_EVENT, ERR_PROD))
            dut.lcache_csr_err_valid.value = int(lcache is not None)
            dut.evq_csr_err_valid.value = int(evq is not None)
            if lcache:
                dut.lcache_csr_err.value = pack_error(*lcache)
                held.append(lcache)
            if evq:
                dut.evq_csr_err.value = pack_error(*evq)
                held.append(evq)

            # counter reports of this cycle
            dut.ingress_csr_stat_valid.value = 0
            dut.evq_csr_stat_valid.value = 0
            owners = self.stat_owners or range(self.geometry.owners)
            if self.start_burst:
                owner = self.start_burst.pop()
                dut.ingress_csr_stat.value = owner << 2 | 1 << 1
                dut.ingress_csr_stat_valid.value = 1
                self.model.command_stat(owner, 1, 0)
            elif rnd.random() < self.stat_rate:
                owner, start = rnd.choice(owners), rnd.getrandbits(1)
                dut.ingress_csr_stat.value = owner << 2 | start << 1 | (1 - start)
                dut.ingress_csr_stat_valid.value = 1
                self.model.command_stat(owner, start, 1 - start)
            if rnd.random() < self.stat_rate:
                owner, expired = rnd.choice(owners), rnd.getrandbits(1)
                discarded = rnd.choice([0, 0, 1, rnd.getrandbits(COUNT_BITS)])
                if not expired and not discarded:
                    discarded = 1
                dut.evq_csr_stat.value = (owner << 1 | expired) << COUNT_BITS | discarded
                dut.evq_csr_stat_valid.value = 1
                self.model.event_stat(owner, expired, discarded)

    async def ring_reset_monitor(self):
        """Records each ring restart pulse with the owner configuration seen
        in the same cycle."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            mask = int(dut.csr_evq_ring_reset.value)
            if mask:
                self.ring_resets.append((mask, int(dut.owner_cfg.value)))

    async def root_monitor(self):
        """Records each write of now and takes it into the time base, as the
        root would."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value) or not int(dut.csr_root_now_valid.value):
                continue
            value = int(dut.csr_root_now.value)
            self.now_writes.append(value)
            dut.now.value = value
            await RisingEdge(dut.clk)
            assert not int(dut.csr_root_now_valid.value), "write of now held for two cycles"

    def owner_fields(self, owner_cfg, owner):
        width = 139
        item = (owner_cfg >> (width * owner)) & ((1 << width) - 1)
        fields = {}
        for name, bits in [("mod_ticks", 16), ("mod_count", 8), ("prod_addr", 40),
                           ("ring_log2", 5), ("ring_base", 40), ("quota", 21),
                           ("port_mask", 8), ("enable", 1)]:
            fields[name] = item & ((1 << bits) - 1)
            item >>= bits
        return fields

    def ring_fields(self, owner):
        def reg(name):
            return self.model.owner_value(owner, name)
        return {"ring_base": reg("RING_BASE_LO") | reg("RING_BASE_HI") << 32,
                "ring_log2": reg("RING_SIZE"),
                "prod_addr": reg("PROD_ADDR_LO") | reg("PROD_ADDR_HI") << 32}

    # ------------------------------------------------------------------------
    # Accesses checked against the model
    # ------------------------------------------------------------------------

    async def read(self, address):
        result = await self.axil.read(address, 4)
        return result.resp, int.from_bytes(result.data, "little")

    async def check_read(self, address):
        resp, data = await self.read(address)
        want_resp, want_data = self.model.read(address)
        assert (int(resp), data) == (want_resp, want_data), \
            f"read {address:#06x}: {int(resp)}/{data:#010x}, expected {want_resp}/{want_data:#010x}"

    async def check_write(self, address, data):
        want, forward = self.model.write(address, data)
        before = len(self.forwarded)
        self.ring_resets.clear()
        self.now_writes.clear()
        self.fences.clear()
        self.sweep_starts.clear()
        result = await self.axil.write(address, data.to_bytes(4, "little"))
        await RisingEdge(self.dut.clk)
        entry = self.model.entry(address)
        now_written = [data] if want == OKAY and entry is not None and entry[0] == "NOW" else []
        assert self.now_writes == now_written, \
            f"write {address:#06x} -> {want}: writes of now {self.now_writes}, expected {now_written}"
        if want == OKAY and entry is not None and entry[0] in RING_REGS:
            owner = entry[3]
            assert [mask for mask, _ in self.ring_resets] == [1 << owner], \
                f"write {address:#06x}: ring restart pulses {self.ring_resets}, expected owner {owner}"
            fields = self.owner_fields(self.ring_resets[0][1], owner)
            seen = {name: fields[name] for name in ("ring_base", "ring_log2", "prod_addr")}
            assert seen == self.ring_fields(owner), \
                f"ring restart pulse with {seen}, registers {self.ring_fields(owner)}"
        else:
            assert not self.ring_resets, \
                f"write {address:#06x} -> {want}: ring restart pulses {self.ring_resets}"
        if forward is not None:
            assert len(self.forwarded) == before + 1, f"write {address:#06x} not forwarded"
            owner, index, refused = self.forwarded[-1]
            assert (owner, index) == forward, f"forwarded {owner}/{index}, expected {forward}"
            want = SLVERR if refused else OKAY
        else:
            assert len(self.forwarded) == before, f"write {address:#06x} forwarded"
        assert int(result.resp) == want, \
            f"write {address:#06x} <- {data:#010x}: {int(result.resp)}, expected {want}"
        name = entry[0] if entry is not None else None
        fences = [self.model.fence_block(data)] if name == "FENCE_CLEAR" else []
        assert self.fences == fences, f"fence clears {self.fences}, expected {fences}"
        starts = []
        if name == "SWEEP_CTRL" and want == OKAY:
            starts = [(data & 0x3F, (data >> 8) & 1, (data >> 9) & 1)]
        assert self.sweep_starts == starts, f"sweep starts {self.sweep_starts}, expected {starts}"
        return want

    def owners_under_test(self):
        return sorted({0, self.geometry.owners - 1, self.geometry.owners // 2})

    def check_outputs(self):
        """Configuration outputs match the model's registers."""
        g = self.geometry
        model = self.model
        cfg = int(self.dut.cfg.value)
        weights = cfg & ((1 << (4 * g.ports)) - 1)
        cfg >>= 4 * g.ports
        leaf_base = cfg & ((1 << 40) - 1)
        cfg >>= 40
        prescaler = cfg & 0xFFFFFFFF
        cfg >>= 32
        enable = cfg & 1
        prefetch_lead = cfg >> 1
        values = model.values
        assert weights == values[global_address("WRR_WEIGHT")]
        assert leaf_base == values[global_address("LEAF_BASE_LO")] | \
            values[global_address("LEAF_BASE_HI")] << 32
        assert prescaler == values[global_address("PRESCALE")]
        assert enable == values[global_address("CTRL")]
        assert prefetch_lead == values[global_address("PREFETCH_LEAD")]

        width = 139
        owner_cfg = int(self.dut.owner_cfg.value)
        for owner in range(g.owners):
            item = (owner_cfg >> (width * owner)) & ((1 << width) - 1)
            fields = {}
            for name, bits in [("mod_ticks", 16), ("mod_count", 8), ("prod_addr", 40),
                               ("ring_log2", 5), ("ring_base", 40), ("quota", 21),
                               ("port_mask", 8), ("enable", 1)]:
                fields[name] = item & ((1 << bits) - 1)
                item >>= bits

            def reg(name):
                return model.owner_value(owner, name)
            want = {
                "enable": reg("OWNER_CTRL") & 1, "port_mask": reg("OWNER_CTRL") >> 8,
                "quota": reg("QUOTA"),
                "ring_base": reg("RING_BASE_LO") | reg("RING_BASE_HI") << 32,
                "ring_log2": reg("RING_SIZE"),
                "prod_addr": reg("PROD_ADDR_LO") | reg("PROD_ADDR_HI") << 32,
                "mod_count": reg("MODERATION") & 0xFF, "mod_ticks": reg("MODERATION") >> 16,
            }
            assert fields == want, f"owner {owner} outputs {fields}, expected {want}"


async def cycles(dut, count):
    for _ in range(count):
        await RisingEdge(dut.clk)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_values(dut):
    """Every register reads its reset value, and the outputs match."""
    tb = CsrTb(dut, seed=1)
    await tb.start()
    for _, offset, _, _, _ in GLOBAL_REGS:
        await tb.check_read(offset)
    for owner in range(tb.geometry.owners):
        for name, _, _, _, _ in OWNER_REGS:
            await tb.check_read(owner_address(owner, name))
    tb.check_outputs()
    assert int(dut.irq_error.value) == 0
    assert not tb.ring_resets, f"ring restart pulses after reset: {tb.ring_resets}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_ring_restart(dut):
    """Every accepted ring register write pulses its owner's restart, also
    when it writes the value already held."""
    tb = CsrTb(dut, seed=8)
    await tb.start()
    rnd = tb.random
    for owner in tb.owners_under_test():
        for name in RING_REGS:
            address = owner_address(owner, name)
            value = rnd.randint(4, 20) if name == "RING_SIZE" else rnd.getrandbits(32)
            assert await tb.check_write(address, value) == OKAY
            assert await tb.check_write(address, value) == OKAY
            await tb.check_read(address)
        # writes that are not ring registers, and refused ones, give no pulse
        assert await tb.check_write(owner_address(owner, "MODERATION"), 0x00030002) == OKAY
        assert await tb.check_write(owner_address(owner, "RING_SIZE"), 3) == SLVERR
        assert await tb.check_write(owner_address(owner, "OWNER_CTRL"), 0xFF01) == OKAY
        assert await tb.check_write(owner_address(owner, "PROD_ADDR_LO"), 0x40) == SLVERR
        assert await tb.check_write(owner_address(owner, "OWNER_CTRL"), 0xFF00) == OKAY
    tb.check_outputs()


@watchdog.test(WATCHDOG_CYCLES)
async def test_read_write(dut):
    """Every writable register takes random values, reads them back and drives its output."""
    tb = CsrTb(dut, seed=2)
    await tb.start()
    rnd = tb.random
    for _ in range(3):
        for name, offset, access, _, _ in GLOBAL_REGS:
            if access in ("RW", "NOW", "FENCE", "SWEEP", "W1C"):
                await tb.check_write(offset, rnd.getrandbits(32))
                await tb.check_read(offset)
        for owner in tb.owners_under_test():
            # ring registers first, while the owner is idle, then the quota
            for name in ("RING_SIZE", "RING_BASE_LO", "RING_BASE_HI", "PROD_ADDR_LO",
                         "PROD_ADDR_HI", "MODERATION", "QUOTA", "OWNER_CTRL"):
                value = rnd.getrandbits(32)
                if name == "RING_SIZE":
                    value = (value & ~0x1F) | rnd.randint(4, 20)
                if name == "QUOTA":
                    value = rnd.randint(0, 1 << tb.model.owner_value(owner, "RING_SIZE"))
                if name == "OWNER_CTRL":
                    value &= ~1
                await tb.check_write(owner_address(owner, name), value)
                await tb.check_read(owner_address(owner, name))
        tb.check_outputs()


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_lead(dut):
    """PREFETCH_LEAD resets to 320, keeps its low 16 bits on a write, reads
    them back and drives them to the root."""
    tb = CsrTb(dut, seed=12)
    await tb.start()
    address = global_address("PREFETCH_LEAD")
    resp, data = await tb.read(address)
    assert (int(resp), data) == (OKAY, 320), f"PREFETCH_LEAD after reset {int(resp)}/{data}"
    tb.check_outputs()
    for value in (0, 1, 0xFFFF, 0x12345678, 0xFFFF0000, 384, tb.random.getrandbits(32)):
        assert await tb.check_write(address, value) == OKAY
        resp, data = await tb.read(address)
        assert (int(resp), data) == (OKAY, value & 0xFFFF), \
            f"PREFETCH_LEAD wrote {value:#x}, read {int(resp)}/{data:#x}"
        await cycles(dut, 2)
        tb.check_outputs()


@watchdog.test(WATCHDOG_CYCLES)
async def test_refusals(dut):
    """Refused writes answer SLVERR and change nothing."""
    tb = CsrTb(dut, seed=3)
    await tb.start()
    for owner in tb.owners_under_test():
        quota = owner_address(owner, "QUOTA")
        size = owner_address(owner, "RING_SIZE")
        ctrl = owner_address(owner, "OWNER_CTRL")
        base = owner_address(owner, "RING_BASE_LO")
        # quota against the ring of 16 events
        assert await tb.check_write(quota, 17) == SLVERR
        assert await tb.check_write(quota, 16) == OKAY
        assert await tb.check_write(quota, 0x00200000) == OKAY  # reserved bits ignored
        assert await tb.check_write(quota, 16) == OKAY
        # ring size range and quota
        for value in (0, 3, 21, 31):
            assert await tb.check_write(size, value) == SLVERR
        assert await tb.check_write(size, 0x20 | 20) == OKAY
        assert await tb.check_write(quota, 1 << 20) == OKAY
        assert await tb.check_write(size, 19) == SLVERR
        assert await tb.check_write(quota, 300) == OKAY
        assert await tb.check_write(size, 8) == SLVERR
        assert await tb.check_write(size, 9) == OKAY
        await tb.check_read(size)
        # ring registers while enabled or while the count is not zero
        assert await tb.check_write(ctrl, 0x0000AA01) == OKAY
        for name in ("RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "PROD_ADDR_LO",
                     "PROD_ADDR_HI"):
            assert await tb.check_write(owner_address(owner, name), 0x10) == SLVERR
        assert await tb.check_write(quota, 7) == OKAY
        assert await tb.check_write(ctrl, 0x0000AA00) == OKAY
        tb.model.count[owner] = 1
        tb.drive_inputs()
        assert await tb.check_write(base, 0x1230) == SLVERR
        tb.model.count[owner] = 0
        tb.drive_inputs()
        assert await tb.check_write(base, 0x1230) == OKAY
        for name, _, _, _, _ in OWNER_REGS:
            await tb.check_read(owner_address(owner, name))
    # read-only registers
    for name, offset, access, _, _ in GLOBAL_REGS:
        if access == "RO":
            assert await tb.check_write(offset, 0xFFFFFFFF) == SLVERR
            await tb.check_read(offset)
    for name in ("PROD_INDEX", "COUNT", "RING_STATUS", "START_COUNT", "ERROR_COUNT"):
        assert await tb.check_write(owner_address(0, name), 1) == SLVERR
    tb.check_outputs()


@watchdog.test(WATCHDOG_CYCLES)
async def test_now_write(dut):
    """NOW takes a write only while ENABLE is clear and the root is idle, and
    passes the value to the root once."""
    tb = CsrTb(dut, seed=9)
    await tb.start()
    now = global_address("NOW")
    ctrl = global_address("CTRL")
    assert await tb.check_write(now, 0xFFFFFF00) == OKAY
    await tb.check_read(now)
    assert await tb.check_write(now, 0x00000005) == OKAY
    await tb.check_read(now)

    # root busy, enabled, or both
    for enable, idle in ((0, 0), (1, 1), (1, 0)):
        assert await tb.check_write(ctrl, enable) == OKAY
        tb.model.root_idle = idle
        tb.drive_inputs()
        assert await tb.check_write(now, 0xFFFFFFF0) == SLVERR
        await tb.check_read(now)
        tb.check_outputs()

    # disabled and idle again
    assert await tb.check_write(ctrl, 0) == OKAY
    tb.model.root_idle = 1
    tb.drive_inputs()
    assert await tb.check_write(now, 0x80000000) == OKAY
    await tb.check_read(now)
    tb.check_outputs()

    # the root turns busy while the write waits for its data
    tb.model.root_idle = 0
    tb.now_writes.clear()
    write = cocotb.start_soon(tb.axil.write(now, (0x1234).to_bytes(4, "little")))
    await cycles(dut, 1)
    tb.drive_inputs()
    result = await write
    assert int(result.resp) == SLVERR and not tb.now_writes


@watchdog.test(WATCHDOG_CYCLES)
async def test_unmapped(dut):
    """Unmapped addresses answer SLVERR to reads and writes."""
    tb = CsrTb(dut, seed=4)
    await tb.start()
    addresses = list(UNMAPPED) + [0x2000, 0x3000, 0xFFFC, 0x8000]
    if tb.geometry.owners < 64:
        addresses += [owner_address(tb.geometry.owners, "OWNER_CTRL"),
                      0x1000 + 63 * 0x40 + 0x24]
    for address in addresses:
        assert tb.model.entry(address) is None
        await tb.check_read(address)
        assert await tb.check_write(address, 0xFFFFFFFF) == SLVERR
    tb.check_outputs()


@watchdog.test(WATCHDOG_CYCLES)
async def test_live_values(dut):
    """Time base, root, init state, counts and ring indices read from their inputs."""
    tb = CsrTb(dut, seed=5)
    await tb.start()
    rnd = tb.random
    g = tb.geometry
    for _ in range(4):
        tb.model.now = rnd.getrandbits(32)
        tb.model.root = (rnd.getrandbits(1), rnd.getrandbits(32), rnd.getrandbits(g.slot_bits))
        tb.model.init_done = rnd.getrandbits(1)
        for owner in range(g.owners):
            tb.model.count[owner] = rnd.getrandbits(COUNT_BITS)
            ring = tb.model.rings[owner]
            ring.prod = rnd.getrandbits(RING_IDX_BITS)
            ring.cons = rnd.getrandbits(RING_IDX_BITS)
            ring.failed = rnd.getrandbits(1)
        tb.drive_inputs()
        for name in ("STATUS", "NOW", "ROOT_DL", "ROOT_SLOT"):
            await tb.check_read(global_address(name))
        for owner in tb.owners_under_test():
            for name in ("PROD_INDEX", "CONS_INDEX", "COUNT", "RING_STATUS"):
                await tb.check_read(owner_address(owner, name))


@watchdog.test(WATCHDOG_CYCLES)
async def test_cons_index(dut):
    """Consumer-index writes are forwarded, and refusals answer SLVERR."""
    tb = CsrTb(dut, seed=6)
    await tb.start()
    for owner in tb.owners_under_test():
        address = owner_address(owner, "CONS_INDEX")
        ring = tb.model.rings[owner]
        ring.prod = 10
        tb.drive_inputs()
        assert await tb.check_write(address, 4) == OKAY
        assert await tb.check_write(address, 11) == SLVERR
        assert await tb.check_write(address, 10) == OKAY
        assert await tb.check_write(address, 10) == OKAY
        # bits at and above k + 1 are refused before the event queue sees them
        assert await tb.check_write(address, 32) == SLVERR
        assert await tb.check_write(address, 1 << 21) == SLVERR
        assert await tb.check_write(address, 0x80000000) == SLVERR
        # a ring that wraps
        ring.prod = 3
        tb.drive_inputs()
        assert await tb.check_write(address, 31) == OKAY
        assert await tb.check_write(address, 2) == OKAY
        assert await tb.check_write(address, 5) == SLVERR
        await tb.check_read(address)
    # slow event queue
    tb.cons_delay = (5, 12)
    ring = tb.model.rings[0]
    ring.prod = 9
    tb.drive_inputs()
    assert await tb.check_write(owner_address(0, "CONS_INDEX"), 9) == OKAY


@watchdog.test(WATCHDOG_CYCLES)
async def test_first_cycle(dut):
    """Ready is low in reset, and accesses from the first cycle after reset are answered."""
    tb = CsrTb(dut, seed=7)
    await tb.start()
    await tb.check_write(global_address("PRESCALE"), 77)

    # reset in the middle of an access burst
    writes = [cocotb.start_soon(tb.axil.write(global_address("CTRL"), b"\x01\x00\x00\x00"))]
    await cycles(dut, 1)
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                 "s_axil_rvalid", "csr_evq_cons_valid", "csr_order_fence_valid",
                 "csr_sweep_start_valid", "irq_error"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await cycles(dut, 3)
    for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    for task in writes:
        task.cancel()
    tb.model.reset()

    # requests presented in the first cycle after reset
    await Timer(2, unit="ns")
    dut.rst_n.value = 1
    read = cocotb.start_soon(tb.read(global_address("PRESCALE")))
    write = cocotb.start_soon(tb.axil.write(global_address("CTRL"), b"\x01\x00\x00\x00"))
    resp, data = await read
    assert (int(resp), data) == (OKAY, 1), f"first read {int(resp)}/{data:#x}"
    result = await write
    assert int(result.resp) == OKAY
    tb.model.write(global_address("CTRL"), 1)
    await tb.check_read(global_address("CTRL"))
    tb.check_outputs()


@watchdog.test(WATCHDOG_CYCLES)
async def test_write_data_first(dut):
    """Write data offered ahead of its address is taken and held, and the
    write is answered and takes effect once the address arrives."""
    tb = CsrTb(dut, seed=8)
    await tb.start()
    address = global_address("PRESCALE")
    value = 0x2345

    # data alone for four cycles
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    taken = False
    for _ in range(4):
        await RisingEdge(dut.clk)
        if not taken and int(dut.s_axil_wready.value):
            taken = True
            dut.s_axil_wvalid.value = 0
        assert not int(dut.s_axil_bvalid.value), "write answered before its address"
    assert taken, "write data not taken ahead of its address"

    # then the address, and the response
    dut.s_axil_awaddr.value = address
    dut.s_axil_awvalid.value = 1
    resp = None
    for _ in range(16):
        await RisingEdge(dut.clk)
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            dut.s_axil_awvalid.value = 0
        if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
            resp = int(dut.s_axil_bresp.value)
            break
    assert resp is not None, "no write response within 16 cycles of the address"
    want, _ = tb.model.write(address, value)
    assert resp == want, f"write {address:#06x}: {resp}, expected {want}"
    await tb.check_read(address)
    tb.check_outputs()


# ----------------------------------------------------------------------------
# Errors, counters, fence clear and sweep
# ----------------------------------------------------------------------------

async def check_error_log(tb):
    for name in ("IRQ_STATUS", "ERR_INFO", "ERR_ADDR_LO", "ERR_ADDR_HI", "ERR_COUNT"):
        await tb.check_read(global_address(name))
    want = tb.model.irq_status & (tb.model.values[global_address("IRQ_ENABLE")] & 1)
    assert int(tb.dut.irq_error.value) == want, f"irq_error {int(tb.dut.irq_error.value)}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_error_log(dut):
    """Errors of both sources, also in one cycle and in the cycle of a clear:
    the log holds the first since the last clear, the count every one."""
    tb = CsrTb(dut, seed=21)
    await tb.start()
    await check_error_log(tb)
    assert await tb.check_write(global_address("IRQ_ENABLE"), 0xFFFFFFFF) == OKAY
    await check_error_log(tb)

    # one error of each kind, then both sources in every cycle
    tb.error_rate = 1.0
    await cycles(dut, 1)
    tb.error_rate = 0.0
    await cycles(dut, 3)
    assert int(dut.irq_error.value) == 1, "no interrupt after an error"
    await check_error_log(tb)
    assert tb.model.err_count == 2

    # clears in a stream of errors
    tb.error_rate = 0.4
    for _ in range(12):
        tb.clear_pending = True
        assert await tb.check_write(global_address("IRQ_STATUS"), 1) == OKAY
        await cycles(dut, tb.random.randint(0, 4))
    tb.error_rate = 0.0
    await cycles(dut, 3)
    await check_error_log(tb)
    assert tb.clears_seen == 12
    assert tb.clear_with_error > 0, "no error arrived in the cycle of a clear"

    # a clear with no error pending, a write of 0, and the enable off
    assert await tb.check_write(global_address("IRQ_STATUS"), 0) == OKAY
    await check_error_log(tb)
    tb.clear_pending = True
    assert await tb.check_write(global_address("IRQ_STATUS"), 1) == OKAY
    await cycles(dut, 2)
    await check_error_log(tb)
    assert tb.model.irq_status == 0
    tb.error_rate = 0.5
    await cycles(dut, 5)
    tb.error_rate = 0.0
    assert await tb.check_write(global_address("IRQ_ENABLE"), 0) == OKAY
    await cycles(dut, 2)
    await check_error_log(tb)
    assert int(dut.irq_error.value) == 0


@watchdog.test(WATCHDOG_CYCLES)
async def test_error_count_saturates(dut):
    """ERR_COUNT stops at 2^32 - 1."""
    tb = CsrTb(dut, seed=22)
    await tb.start()
    dut.u_errors.error_count_q.value = 0xFFFFFFFD
    tb.model.err_count = 0xFFFFFFFD
    await cycles(dut, 1)
    tb.error_rate = 1.0
    await cycles(dut, 3)
    tb.error_rate = 0.0
    await cycles(dut, 3)
    await check_error_log(tb)
    assert tb.model.err_count == 0xFFFFFFFF


@watchdog.test(WATCHDOG_CYCLES)
async def test_owner_counters(dut):
    """Reports of STARTs, STOPs, EXPIRED events and discarded events reach
    the owner's four counters, with reports from both sources in one cycle."""
    tb = CsrTb(dut, seed=23)
    await tb.start()
    tb.stat_rate = 0.7
    for _ in range(3):
        await cycles(dut, 200)
        tb.stat_rate = 0.0
        await cycles(dut, 2)
        for owner in range(tb.geometry.owners):
            for name in COUNTER_REGS:
                await tb.check_read(owner_address(owner, name))
        tb.stat_rate = 0.7
    tb.stat_rate = 0.0
    for name in COUNTER_REGS:
        assert await tb.check_write(owner_address(0, name), 5) == SLVERR
    assert any(tb.model.counters[0].values())


@watchdog.test(WATCHDOG_CYCLES)
async def test_counter_reads_under_reports(dut):
    """Reports in every cycle for two owners carry the low counter bits over
    many times. A read made meanwhile returns a value between the counts
    before and after it, and the counts are exact once the reports stop."""
    tb = CsrTb(dut, seed=31)
    await tb.start()
    owners = sorted({0, tb.geometry.owners - 1})
    tb.stat_owners = owners
    tb.stat_rate = 1.0
    rnd = tb.random
    for _ in range(300):
        owner = rnd.choice(owners)
        name = rnd.choice(COUNTER_REGS[:3])
        before = tb.model.counters[owner][name]
        resp, data = await tb.read(owner_address(owner, name))
        after = tb.model.counters[owner][name]
        assert int(resp) == OKAY and before <= data <= after, \
            f"owner {owner} {name}: read {data}, counts {before} to {after}"
        await cycles(dut, rnd.randrange(4))
    tb.stat_rate = 0.0
    await cycles(dut, 4)
    for owner in owners:
        for name in COUNTER_REGS:
            await tb.check_read(owner_address(owner, name))
    assert tb.model.counters[0]["START_COUNT"] > 512, "too few reports to carry twice"


@watchdog.test(WATCHDOG_CYCLES)
async def test_counter_read_meets_carry(dut):
    """A START that wraps the low bits of START_COUNT is reported at offsets
    from six cycles after to seven cycles before a read of the same counter,
    so the read meets the carry's read-modify-write at each stage. The read returns the count before or
    after that START, never one a carry short."""
    tb = CsrTb(dut, seed=32)
    await tb.start()
    owner = tb.geometry.owners - 1
    address = owner_address(owner, "START_COUNT")
    for offset in range(-6, 8):
        count = tb.model.counters[owner]["START_COUNT"]
        tb.start_burst = [owner] * ((255 - count) % 256)
        while tb.start_burst:
            await RisingEdge(dut.clk)
        await cycles(dut, 4)
        before = tb.model.counters[owner]["START_COUNT"]
        assert before % 256 == 255
        if offset < 0:
            read = cocotb.start_soon(tb.read(address))
            await cycles(dut, -offset)
            tb.start_burst = [owner]
        else:
            tb.start_burst = [owner]
            await cycles(dut, offset)
            read = cocotb.start_soon(tb.read(address))
        resp, data = await read
        await cycles(dut, 4)
        assert int(resp) == OKAY and data in (before, before + 1), \
            f"offset {offset}: read {data}, counts {before} and {before + 1}"
        await tb.check_read(address)


@watchdog.test(WATCHDOG_CYCLES)
async def test_fence_clear(dut):
    """A FENCE_CLEAR write goes to the window, answered only after the
    handshake, with block bits at and above BLOCK_BITS dropped."""
    tb = CsrTb(dut, seed=24)
    await tb.start()
    address = global_address("FENCE_CLEAR")
    for delay in ((0, 0), (1, 3), (8, 15)):
        tb.fence_delay = delay
        for value in (0, 1, tb.random.getrandbits(32), 0xFFFFFFFF):
            assert await tb.check_write(address, value) == OKAY
    await tb.check_read(address)
    # fence clears between consumer-index writes
    tb.model.rings[0].prod = 6
    tb.drive_inputs()
    for index in range(4):
        assert await tb.check_write(owner_address(0, "CONS_INDEX"), index) == OKAY
        assert await tb.check_write(address, index) == OKAY


@watchdog.test(WATCHDOG_CYCLES)
async def test_sweep_ctrl(dut):
    """SWEEP_CTRL refusals, the start pulse and SWEEP_STATUS."""
    tb = CsrTb(dut, seed=25)
    await tb.start()
    owners = tb.geometry.owners
    address = global_address("SWEEP_CTRL")
    last = owners - 1
    flush, rebuild = 1 << 8, 1 << 9

    assert await tb.check_write(address, flush | last) == OKAY
    await tb.check_read(address)
    assert await tb.check_write(address, rebuild | 0xFC00) == OKAY
    await tb.check_read(address)
    for value in (0, flush | rebuild, last | 0x1000):
        assert await tb.check_write(address, value) == SLVERR
    if owners < 64:
        assert await tb.check_write(address, flush | owners) == SLVERR
        assert await tb.check_write(address, rebuild | 63) == SLVERR

    # flush of an enabled owner, rebuild allowed
    assert await tb.check_write(owner_address(last, "OWNER_CTRL"), 0xFF01) == OKAY
    assert await tb.check_write(address, flush | last) == SLVERR
    assert await tb.check_write(address, rebuild | last) == OKAY
    assert await tb.check_write(owner_address(last, "OWNER_CTRL"), 0xFF00) == OKAY

    # busy refuses everything
    tb.model.sweep_busy = 1
    tb.model.sweep_fenced = 0xABCDEF
    tb.drive_inputs()
    await tb.check_read(global_address("SWEEP_STATUS"))
    assert await tb.check_write(address, flush) == SLVERR
    assert await tb.check_write(address, rebuild) == SLVERR
    await tb.check_read(address)
    tb.model.sweep_busy = 0
    tb.drive_inputs()
    await tb.check_read(global_address("SWEEP_STATUS"))
    assert await tb.check_write(address, flush) == OKAY
    await tb.check_read(address)


@watchdog.test(WATCHDOG_CYCLES)
async def test_sweep_back_to_back(dut):
    """A second SWEEP_CTRL write right after the first response is refused
    while the sweep shows busy from the cycle after the start pulse."""
    tb = CsrTb(dut, seed=26)
    await tb.start()
    address = global_address("SWEEP_CTRL")

    async def sweep():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.csr_sweep_start_valid.value):
                tb.model.sweep_busy = 1
                tb.drive_inputs()
    cocotb.start_soon(sweep())
    first = cocotb.start_soon(tb.axil.write(address, (1 << 9).to_bytes(4, "little")))
    second = cocotb.start_soon(tb.axil.write(address, (1 << 9 | 1).to_bytes(4, "little")))
    assert int((await first).resp) == OKAY
    assert int((await second).resp) == SLVERR


@watchdog.test(WATCHDOG_CYCLES)
async def test_ring_fail(dut):
    """A failed ring clears its owner's enable and shows in RING_STATUS."""
    tb = CsrTb(dut, seed=27)
    await tb.start()
    for owner in tb.owners_under_test():
        assert await tb.check_write(owner_address(owner, "OWNER_CTRL"), 0x3301) == OKAY
    victim = tb.owners_under_test()[-1]
    await RisingEdge(dut.clk)
    dut.evq_csr_ring_fail.value = 1 << victim
    tb.model.ring_fail(victim)
    await RisingEdge(dut.clk)
    dut.evq_csr_ring_fail.value = 0
    tb.drive_inputs()
    await cycles(dut, 2)
    tb.check_outputs()
    for owner in tb.owners_under_test():
        await tb.check_read(owner_address(owner, "OWNER_CTRL"))
        await tb.check_read(owner_address(owner, "RING_STATUS"))
    # the owner can be enabled again
    assert await tb.check_write(owner_address(victim, "OWNER_CTRL"), 0x3301) == OKAY
    tb.check_outputs()


@watchdog.test(WATCHDOG_CYCLES)
async def test_now_ingress_busy(dut):
    """A NOW write is refused while a command is inside ingress and accepted
    once every response has left."""
    tb = CsrTb(dut, seed=28)
    await tb.start()
    now = global_address("NOW")
    tb.model.ingress_idle = 0
    tb.drive_inputs()
    assert await tb.check_write(now, 0x1000) == SLVERR
    await tb.check_read(now)
    tb.model.root_idle = 0
    tb.drive_inputs()
    assert await tb.check_write(now, 0x1000) == SLVERR
    tb.model.root_idle = 1
    tb.model.ingress_idle = 1
    tb.drive_inputs()
    assert await tb.check_write(now, 0x2000) == OKAY
    await tb.check_read(now)
