# ============================================================================
# test_top.py
# Directed and random tests of utm_top
# ============================================================================

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, Timer as SimTimer

from bench import LEAF_BASE, SLVERR
from env import UtmTest
from stimulus import Mix, Traffic, start_many
from utm_model import formats as fmt

LONG = 1_000_000


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------

@pyuvm.test()
class RegisterMap(UtmTest):
    """Reset values, access types, unmapped addresses and refusals."""

    watchdog_cycles = 200_000

    async def body(self, bench):
        await bench.reset()
        geo_value = await bench.read_ok(fmt.REG_GEOMETRY)
        bench.geo = fmt.Geometry.from_register(geo_value)
        geo = bench.geo
        await bench.wait_init()
        ports_weights = 0
        for port in range(geo.ports):
            ports_weights |= 1 << (4 * port)
        resets = {
            fmt.REG_ID: fmt.ID_VALUE, fmt.REG_CTRL: 0, fmt.REG_STATUS: 1,
            fmt.REG_PRESCALE: 1, fmt.REG_ROOT_DL: 0, fmt.REG_ROOT_SLOT: 0,
            fmt.REG_LEAF_BASE_LO: 0, fmt.REG_LEAF_BASE_HI: 0,
            fmt.REG_WRR_WEIGHT: ports_weights, fmt.REG_PREFETCH_LEAD: fmt.PREFETCH_LEAD_RESET,
            fmt.REG_FENCE_CLEAR: 0,
            fmt.REG_SWEEP_CTRL: 0, fmt.REG_SWEEP_STATUS: 0, fmt.REG_IRQ_STATUS: 0,
            fmt.REG_IRQ_ENABLE: 0, fmt.REG_ERR_INFO: 0, fmt.REG_ERR_ADDR_LO: 0,
            fmt.REG_ERR_ADDR_HI: 0, fmt.REG_ERR_COUNT: 0,
        }
        for address, value in resets.items():
            read = await bench.read_ok(address)
            bench.check(read == value, f"register {address:#06x} resets to {read:#x}, expected {value:#x}")
        owner_resets = {
            fmt.OWN_CTRL: 0xFF00, fmt.OWN_QUOTA: 0, fmt.OWN_RING_BASE_LO: 0,
            fmt.OWN_RING_BASE_HI: 0, fmt.OWN_RING_SIZE: 4, fmt.OWN_PROD_ADDR_LO: 0,
            fmt.OWN_PROD_ADDR_HI: 0, fmt.OWN_MODERATION: 0, fmt.OWN_PROD_INDEX: 0,
            fmt.OWN_CONS_INDEX: 0, fmt.OWN_COUNT: 0, fmt.OWN_RING_STATUS: 0,
            fmt.OWN_START_COUNT: 0, fmt.OWN_STOP_COUNT: 0, fmt.OWN_EXPIRE_COUNT: 0,
            fmt.OWN_ERROR_COUNT: 0,
        }
        for owner in sorted({0, geo.owners - 1}):
            for offset, value in owner_resets.items():
                read = await bench.read_ok(fmt.owner_reg(owner, offset))
                bench.check(read == value, f"owner {owner} register {offset:#04x} resets to "
                                           f"{read:#x}, expected {value:#x}")

        # unmapped addresses and owners beyond OWNERS
        unmapped = [0x003C, 0x0048, 0x004C, 0x0060, 0x0800, 0x0FFC]
        if geo.owners < 64:
            unmapped += [fmt.owner_reg(geo.owners, 0), fmt.owner_reg(63, 0x24)]
        for address in unmapped:
            _, resp = await bench.read(address)
            bench.check(resp == 2, f"read of unmapped {address:#06x} answered {resp}")
            resp = await bench.write(address, 0x1234)
            bench.check(resp == 2, f"write of unmapped {address:#06x} answered {resp}")

        # read-only registers refuse writes and keep their values
        for address in (fmt.REG_ID, fmt.REG_GEOMETRY, fmt.REG_STATUS,
                        fmt.REG_ROOT_DL, fmt.REG_ROOT_SLOT):
            before = await bench.read_ok(address)
            resp = await bench.write(address, 0xFFFFFFFF)
            bench.check(resp == 2, f"write of read-only {address:#06x} answered {resp}")
            after = await bench.read_ok(address)
            bench.check(after == before, f"read-only {address:#06x} changed to {after:#x}")
        for offset in (fmt.OWN_PROD_INDEX, fmt.OWN_COUNT, fmt.OWN_RING_STATUS):
            resp = await bench.write(fmt.owner_reg(0, offset), 5)
            bench.check(resp == 2, f"write of read-only owner register {offset:#x} answered {resp}")

        # NOW takes a write while disabled and idle, and runs on from it
        await bench.write_ok(fmt.REG_NOW, 0x89ABCDEF)
        value = await bench.read_ok(fmt.REG_NOW)
        bench.check((value - 0x89ABCDEF) & fmt.MASK32 < 64, f"NOW reads {value:#x} after a write of 0x89abcdef")

        # field masks
        await bench.write_ok(fmt.REG_LEAF_BASE_LO, 0xFFFFFFFF)
        value = await bench.read_ok(fmt.REG_LEAF_BASE_LO)
        bench.check(value == 0xFFFFF000, f"LEAF_BASE_LO reads {value:#x}")
        await bench.write_ok(fmt.REG_LEAF_BASE_HI, 0xFFFFFFFF)
        value = await bench.read_ok(fmt.REG_LEAF_BASE_HI)
        bench.check(value == 0xFF, f"LEAF_BASE_HI reads {value:#x}")

        # The block may read the leaf region once ENABLE is set, so the
        # region is placed and zeroed before the CTRL check below.
        await bench.write_ok(fmt.REG_LEAF_BASE_LO, LEAF_BASE & 0xFFFFFFFF)
        await bench.write_ok(fmt.REG_LEAF_BASE_HI, LEAF_BASE >> 32)
        bench.memory.zero(LEAF_BASE, geo.leaf_bytes)
        high = await bench.read_ok(fmt.REG_LEAF_BASE_HI)
        low = await bench.read_ok(fmt.REG_LEAF_BASE_LO)
        bench.check(high << 32 | low == LEAF_BASE, f"LEAF_BASE reads {high:#x}_{low:08x} after a rewrite")

        await bench.write_ok(fmt.REG_WRR_WEIGHT, 0xFFFFFFFF)
        value = await bench.read_ok(fmt.REG_WRR_WEIGHT)
        mask = (1 << (4 * geo.ports)) - 1
        bench.check(value == 0xFFFFFFFF & mask, f"WRR_WEIGHT reads {value:#x}")
        await bench.write_ok(fmt.REG_PREFETCH_LEAD, 0xFFFFFFFF)
        value = await bench.read_ok(fmt.REG_PREFETCH_LEAD)
        bench.check(value == 0xFFFF, f"PREFETCH_LEAD reads {value:#x}")
        await bench.write_ok(fmt.REG_PREFETCH_LEAD, fmt.PREFETCH_LEAD_RESET)
        await bench.write_ok(fmt.REG_CTRL, 0xFFFFFFFF)
        value = await bench.read_ok(fmt.REG_CTRL)
        bench.check(value == 1, f"CTRL reads {value:#x}")
        await bench.write_ok(fmt.REG_CTRL, 0)

        # owner table rules, through the model
        from utm_model import UtmModel
        bench.model = UtmModel(geo, bench.time)
        owner = geo.owners - 1
        await bench.owner_write(owner, fmt.OWN_RING_BASE_LO, 0xFFFFFFFF, expect=True)
        value = await bench.owner_read(owner, fmt.OWN_RING_BASE_LO)
        bench.check(value == 0xFFFFFFF0, f"RING_BASE_LO reads {value:#x}")
        await bench.owner_write(owner, fmt.OWN_PROD_ADDR_LO, 0xFFFFFFFF, expect=True)
        value = await bench.owner_read(owner, fmt.OWN_PROD_ADDR_LO)
        bench.check(value == 0xFFFFFFFC, f"PROD_ADDR_LO reads {value:#x}")
        await bench.owner_write(owner, fmt.OWN_QUOTA, 17, expect=False)
        await bench.owner_write(owner, fmt.OWN_QUOTA, 16, expect=True)
        await bench.owner_write(owner, fmt.OWN_RING_SIZE, 3, expect=False)
        await bench.owner_write(owner, fmt.OWN_RING_SIZE, 21, expect=False)
        await bench.owner_write(owner, fmt.OWN_RING_SIZE, 20, expect=True)
        await bench.owner_write(owner, fmt.OWN_QUOTA, 1 << 20, expect=True)
        await bench.owner_write(owner, fmt.OWN_QUOTA, (1 << 20) + 1, expect=False)
        await bench.owner_write(owner, fmt.OWN_RING_SIZE, 19, expect=False)
        value = await bench.owner_read(owner, fmt.OWN_QUOTA)
        bench.check(value == 1 << 20, f"QUOTA reads {value:#x} after refusals")
        await bench.owner_write(owner, fmt.OWN_QUOTA, 64, expect=True)
        await bench.owner_write(owner, fmt.OWN_CTRL, 0x1234501, expect=True)
        value = await bench.owner_read(owner, fmt.OWN_CTRL)
        bench.check(value == 0x4501, f"OWNER_CTRL reads {value:#x}")
        for offset in (fmt.OWN_RING_BASE_LO, fmt.OWN_RING_BASE_HI, fmt.OWN_RING_SIZE,
                       fmt.OWN_PROD_ADDR_LO, fmt.OWN_PROD_ADDR_HI):
            await bench.owner_write(owner, offset, 8, expect=False)
        await bench.owner_write(owner, fmt.OWN_CONS_INDEX, 1, expect=False)
        await bench.owner_write(owner, fmt.OWN_CONS_INDEX, 0, expect=True)
        await bench.owner_write(owner, fmt.OWN_MODERATION, 0xFFFFFFFF, expect=True)
        value = await bench.owner_read(owner, fmt.OWN_MODERATION)
        bench.check(value == 0xFFFF00FF, f"MODERATION reads {value:#x}")
        await bench.owner_write(owner, fmt.OWN_CTRL, 0, expect=True)
        await bench.owner_write(owner, fmt.OWN_RING_SIZE, 12, expect=True)
        value = await bench.owner_read(owner, fmt.OWN_RING_SIZE)
        bench.check(value == 12, f"RING_SIZE reads {value}")


@pyuvm.test()
class QuietBeforeEnable(UtmTest):
    """No memory access between reset and the first ENABLE."""

    async def body(self, bench):
        accesses = []
        bench.memory.on_read = lambda burst: accesses.append(("read", burst.addr, bench.cycle))
        bench.memory.on_aw = lambda burst: accesses.append(("write", burst.addr, bench.cycle))
        await bench.reset()
        await bench.wait_init()
        await bench.cycles(4000)
        bench.check(not accesses, f"{len(accesses)} memory accesses before ENABLE, first "
                                  f"{[(kind, hex(address), cycle) for kind, address, cycle in accesses[:4]]}")


# ----------------------------------------------------------------------------
# Commands and statuses
# ----------------------------------------------------------------------------

@pyuvm.test()
class Statuses(UtmTest):
    """Every status, the order of the ingress checks and ignored fields."""

    async def body(self, bench):
        await bench.bring_up(prescale=32, owners=[0, 1], quota=8, ring_log2=4)
        geo = bench.geo
        last = geo.ports - 1
        other = 1 if geo.owners > 1 else 0
        if other:
            await bench.owner_write(1, fmt.OWN_CTRL, 0x0101 if geo.ports > 1 else 0x0001, expect=True)
        else:
            await bench.owner_write(0, fmt.OWN_QUOTA, 16, expect=True)

        # START ignores its handle field and keeps its tag, reserved bits ignored
        rsp = await bench.expect(0, fmt.START, fmt.OK, 0, 0xFFFFFFFF, LONG, 0xABC, reserved=0xFFFFF)
        timer = rsp.handle
        rsp = await bench.expect(last, fmt.RESTART, fmt.OK, 0, timer, LONG + 5, 0x123)
        bench.check(rsp.handle == timer, "RESTART echoes its handle")

        # bad opcodes, with every other field also bad
        for opcode in (0x00, 0x04, 0x80, 0xFF):
            await bench.expect(0, opcode, fmt.BAD_OPCODE, 0xFF, 0xFFFFFFFF, 0xFFFFFFFF)
        # bad owners: beyond OWNERS, disabled, port not in mask
        await bench.expect(0, fmt.START, fmt.BAD_OWNER, geo.owners, 0, 1 << 31)
        await bench.expect(0, fmt.START, fmt.BAD_OWNER, 0xFF, 0, 10)
        await bench.expect(0, fmt.STOP, fmt.BAD_OWNER, 2 if geo.owners > 2 else 0xFF,
                           0xFFFFFFFF)
        if geo.ports > 1 and other:
            await bench.expect(1, fmt.START, fmt.BAD_OWNER, 1, 0, 10)
            await bench.expect(1, fmt.STOP, fmt.BAD_OWNER, 1, timer)
        # BAD_HANDLE before HORIZON
        if geo.slot_bits < 20:
            high = 1 << geo.slot_bits
            await bench.expect(0, fmt.STOP, fmt.BAD_HANDLE, 0, timer | high)
            await bench.expect(0, fmt.RESTART, fmt.BAD_HANDLE, 0, 1 << 19, 1 << 31)
        # HORIZON before QUOTA, and the last legal duration
        await bench.expect(0, fmt.START, fmt.HORIZON, 0, 0, 1 << 31)
        await bench.expect(0, fmt.START, fmt.HORIZON, 0, 0, 0xFFFFFFFF)
        await bench.expect(0, fmt.RESTART, fmt.HORIZON, 0, timer, 1 << 31)
        far = (await bench.expect(0, fmt.START, fmt.OK, 0, 0, (1 << 31) - 1, 7)).handle

        # QUOTA: the other owner is filled to its quota
        handles = []
        room = bench.model.owners[other].quota - bench.model.quota_count(other)
        for index in range(room):
            handles.append((await bench.expect(0, fmt.START, fmt.OK, other, 0, LONG, index)).handle)
        await bench.expect(0, fmt.START, fmt.QUOTA, other, 0, 5)
        await bench.expect(0, fmt.START, fmt.HORIZON, other, 0, 1 << 31)

        # STALE and NOT_OWNER
        if other:
            await bench.expect(0, fmt.STOP, fmt.NOT_OWNER, 0, handles[0])
            await bench.expect(last, fmt.RESTART, fmt.NOT_OWNER, 0, handles[0], 10)
        await bench.expect(0, fmt.STOP, fmt.OK, other, handles[0])
        await bench.expect(0, fmt.STOP, fmt.STALE, other, handles[0])
        await bench.expect(0, fmt.RESTART, fmt.STALE, other, handles[0], 10)
        await bench.expect(0, fmt.STOP, fmt.STALE, 0, handles[0])
        wrong_gen = (handles[1] + (1 << 20)) & 0xFFFFFFFF
        await bench.expect(0, fmt.STOP, fmt.STALE, other, wrong_gen)
        never = next(slot for slot in range(geo.slots) if slot not in bench.model.slot_gen)
        await bench.expect(0, fmt.STOP, fmt.STALE, 0, fmt.handle_of(never, 1))
        await bench.expect(0, fmt.STOP, fmt.STALE, 0, fmt.handle_of(never, 0))
        # the freed unit lets a START in again
        handles.append((await bench.expect(0, fmt.START, fmt.OK, other, 0, 0, 0x55)).handle)

        # duration 0 fires at once, a RESTART to 0 as well
        await bench.expect(0, fmt.RESTART, fmt.OK, other, handles[1], 0)
        await bench.expect(0, fmt.STOP, fmt.OK, 0, far)
        await bench.quiesce()

        # owner disabled after its timers: events still arrive, commands refused
        await bench.expect(0, fmt.RESTART, fmt.OK, other, handles[2], 40)
        await bench.owner_write(other, fmt.OWN_CTRL, 0, expect=True)
        await bench.expect(0, fmt.STOP, fmt.BAD_OWNER, other, handles[3])
        await bench.quiesce()
        await bench.owner_write(other, fmt.OWN_CTRL, 0xFF01, expect=True)
        for handle in handles[3:]:
            if bench.model.timers[handle].state == "live":
                await bench.expect(0, fmt.STOP, fmt.OK, other, handle)
        for handle in bench.live_handles():
            await bench.expect(0, fmt.STOP, fmt.OK, bench.model.timers[handle].owner, handle)
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Expiry order
# ----------------------------------------------------------------------------

@pyuvm.test()
class ExpiryOrder(UtmTest):
    """Many deadlines with ties, across owners and blocks."""

    async def body(self, bench):
        await bench.bring_up(prescale=8, quota=64, ring_log2=6)
        geo = bench.geo
        owners = list(range(min(geo.owners, 8)))
        count = min(geo.slots - 4, 200)
        for index in range(count):
            port = index % geo.ports
            bench.send(port, fmt.START, owners[index % len(owners)], 0,
                       400 + bench.random.choice([0, 0, 5, 17, 40, 41, 90]), index & 0xFFF)
            if bench.streams.queued(port) > 3:
                await ClockCycles(bench.dut.clk, 4)
        await bench.drain()
        await bench.expire_all()
        await bench.quiesce()
        bench.check(bench.model.stats["events"] >= count, "every timer expired")


# ----------------------------------------------------------------------------
# Random traffic
# ----------------------------------------------------------------------------

class RandomBase(UtmTest):
    commands = 1500
    mix = Mix(start=0.35, stop=0.3, restart=0.35, faults=0.03, stale=0.1, foreign=0.05,
              durations=(50, 3000), short=0.15)
    prescale = 4
    rsp_ready = 1.0
    cmd_valid = 1.0
    mem_ready = 1.0
    jitter = 0

    async def body(self, bench):
        await bench.bring_up(prescale=self.prescale, quota=48, ring_log2=6)
        for port in range(bench.geo.ports):
            bench.streams.ready_chance[port] = self.rsp_ready
            bench.streams.valid_chance[port] = self.cmd_valid
        bench.memory.ready_chance = self.mem_ready
        bench.memory.jitter = self.jitter
        traffic = Traffic(bench, self.mix)
        await traffic.run(self.commands)
        await bench.drain()
        for port in range(bench.geo.ports):
            bench.streams.ready_chance[port] = 1.0
        await bench.quiesce()
        bench.log.info("random: %s", bench.model.stats)


@pyuvm.test()
class RandomTraffic(RandomBase):
    """Every port at once, faults, stale and foreign handles."""


@pyuvm.test()
class RandomBackpressure(RandomBase):
    """Random ready on responses and memory, gaps on commands, slow memory."""

    commands = 1200
    rsp_ready = 0.4
    cmd_valid = 0.6
    mem_ready = 0.5
    jitter = 150
    read_latency = 350
    write_latency = 350


# ----------------------------------------------------------------------------
# Races with expiry
# ----------------------------------------------------------------------------

@pyuvm.test()
class StopAtExpiry(UtmTest):
    """STOP and RESTART sent in the cycles around the root match."""

    async def body(self, bench):
        await bench.bring_up(prescale=1, owners=[0], quota=64, ring_log2=6)
        geo = bench.geo
        for offset in range(-24, 25, 2):
            rsp = await bench.expect(0, fmt.START, fmt.OK, 0, 0, 600, offset & 0xFFF)
            timer = bench.model.timers[rsp.handle]
            due = bench.time.cycle_reaching(timer.dl_hi)
            while bench.cycle < due + offset - 2:
                await RisingEdge(bench.dut.clk)
            opcode = fmt.STOP if offset % 4 == 0 else fmt.RESTART
            port = (offset // 2) % geo.ports
            await bench.call(port, opcode, 0, rsp.handle, 300)
            await bench.quiesce()
        stats = {fmt.STATUS_NAMES[status]: number
                 for (opcode, status), number in bench.model.status_seen.items()
                 if opcode in (fmt.STOP, fmt.RESTART)}
        bench.log.info("outcomes around the match: %s", stats)


@pyuvm.test()
class FailedInserts(UtmTest):
    """Failed and merged inserts earlier than the root must not stop expiry."""

    async def body(self, bench):
        await bench.bring_up(prescale=16, owners=[0, 1], quota=16, ring_log2=4)
        geo = bench.geo
        root = (await bench.expect(0, fmt.START, fmt.OK, 0, 0, 300, 1)).handle
        spare = (await bench.expect(0, fmt.START, fmt.OK, 0, 0, LONG, 2)).handle
        await bench.expect(0, fmt.STOP, fmt.OK, 0, spare)
        # stale RESTART with an earlier deadline
        await bench.expect(0, fmt.RESTART, fmt.STALE, 0, spare, 5)
        # RESTART from a non-owner with an earlier deadline
        await bench.expect(0, fmt.RESTART, fmt.NOT_OWNER, 1, root, 5)
        # two RESTARTs back to back on one port, which may merge
        other = (await bench.expect(0, fmt.START, fmt.OK, 0, 0, LONG, 3)).handle
        for _ in range(3):
            bench.send(0, fmt.RESTART, 0, other, 10)
            bench.send(0, fmt.RESTART, 0, other, LONG)
        await bench.drain()
        start = bench.cycle
        while bench.model.timers[root].state == "live":
            bench.check(bench.cycle - start < 100_000, "the root timer never fired")
            await bench.cycles(64)
        await bench.quiesce()
        if bench.model.timers[other].state == "live":
            await bench.expect(0, fmt.STOP, fmt.OK, 0, other)
        await bench.quiesce()


@pyuvm.test()
class StaleAfterReuse(UtmTest):
    """START and STOP churn until slots come back, then stale handles."""

    async def body(self, bench):
        await bench.bring_up(prescale=64, owners=[0, 1], quota=64, ring_log2=6)
        geo = bench.geo
        old = {}
        reused = []
        for round_number in range(40):
            for port in range(geo.ports):
                bench.send(port, fmt.START, 0, 0, LONG, round_number)
            await bench.drain()
            for handle in bench.live_handles(0):
                slot = fmt.handle_slot(handle)
                if slot in old and old[slot] != handle:
                    reused.append((old[slot], handle))
                old[slot] = handle
                bench.send(bench.random.randrange(geo.ports), fmt.STOP, 0, handle)
            await bench.drain()
            if len(reused) >= 8:
                break
        bench.log.info("slots reused: %d, distinct slots used: %d", len(reused), len(old))
        bench.check(reused, "no slot came back within the churn")
        for stale, fresh in reused:
            await bench.expect(0, fmt.STOP, fmt.STALE, 0, stale)
            await bench.expect(0, fmt.RESTART, fmt.STALE, 0, stale, 5)
        for handle in bench.live_handles():
            await bench.expect(0, fmt.STOP, fmt.OK, bench.model.timers[handle].owner, handle)
        await bench.quiesce()


@pyuvm.test()
class RestartRaise(UtmTest):
    """A RESTART raises a block minimum while a sibling block is being filled."""

    async def body(self, bench):
        await bench.bring_up(prescale=16, owners=[0], quota=256, ring_log2=8)
        geo = bench.geo
        count = min(geo.slots // 2, 240)
        await start_many(bench, count, 0, 5000, spread=3000)
        by_block = {}
        for timer in bench.model.live.values():
            by_block.setdefault(timer.slot // geo.d, []).append(timer)
        pairs = []
        blocks = sorted(by_block)
        for block in blocks:
            for sibling in blocks:
                if sibling != block and sibling // geo.d == block // geo.d:
                    pairs.append((block, sibling))
                    break
        bench.check(pairs, "no two sibling blocks hold timers")
        for block, sibling in pairs[:12]:
            # push both blocks out of the cache with traffic elsewhere
            others = [b for b in blocks if b // geo.d != block // geo.d][:geo.cache_blocks * 2]
            for other in others:
                timer = by_block[other][0]
                if timer.state == "live":
                    bench.send(1 % geo.ports, fmt.RESTART, 0, timer.handle, 4000 + bench.random.randrange(2000))
            await bench.drain()
            low = min((t for t in by_block[block] if t.state == "live"), key=lambda t: t.dl_lo, default=None)
            far = next((t for t in by_block[sibling] if t.state == "live"), None)
            if low is None or far is None:
                continue
            bench.send(0, fmt.STOP, 0, far.handle) if bench.random.random() < 0.5 else \
                bench.send(0, fmt.RESTART, 0, far.handle, 3000)
            bench.send(0, fmt.RESTART, 0, low.handle, 6000 + bench.random.randrange(1000))
            await bench.drain()
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Time
# ----------------------------------------------------------------------------

@pyuvm.test()
class LongDurations(UtmTest):
    """Keys near 2^31 next to due timers; the horizon limit."""

    async def body(self, bench):
        await bench.bring_up(prescale=2, owners=[0], quota=64, ring_log2=6)
        longest = (1 << 31) - 1
        handles = []
        for duration in (longest, longest - 1, 1 << 30, (1 << 31) - 1000, 3, 0, 200):
            handles.append((await bench.expect(0, fmt.START, fmt.OK, 0, 0, duration, duration & 0xFFF)).handle)
        await bench.expect(0, fmt.START, fmt.HORIZON, 0, 0, 1 << 31)
        await bench.expect(0, fmt.RESTART, fmt.OK, 0, handles[3], longest)
        await bench.quiesce()
        for handle in bench.live_handles():
            await bench.expect(0, fmt.RESTART, fmt.OK, 0, handle, 100)
        await bench.quiesce()


WRAP_START = 0xFFFFFF00

# long enough that a command with a miss takes a few ticks at most
WRAP_PRESCALE = 64


async def wait_now(bench, value, limit=200_000):
    """Wait until now has surely reached value, in serial order."""
    start = bench.cycle
    while fmt.serial_diff(bench.time.now_range(bench.cycle)[0], value) < 0:
        bench.check(bench.cycle - start < limit, f"now never reached {value:#x}")
        await bench.cycles(4)


async def hold_time(bench, limit=200_000):
    """Hold now, then wait until every due timer has fired and nothing moves."""
    await bench.set_prescale(0)
    now = bench.time.value
    start = bench.cycle
    while True:
        await bench.cycles(16)
        due = [timer for timer in bench.model.live.values()
               if fmt.serial_diff(timer.dl_hi, now) <= 0]
        if not due and not bench.busy():
            return now
        bench.check(bench.cycle - start < limit,
                    f"{len(due)} due timers still live at now {now:#x}")


async def check_root_serial(bench, now):
    """The root is the earliest live timer in serial order from now."""
    live = list(bench.model.live.values())
    slot_word = await bench.read_ok(fmt.REG_ROOT_SLOT)
    deadline = await bench.read_ok(fmt.REG_ROOT_DL)
    bench.check(slot_word >> 31 == bool(live), f"ROOT_SLOT {slot_word:#x} with {len(live)} live timers")
    if not live:
        return
    first = min(fmt.serial_diff(timer.dl_hi, now) for timer in live)
    candidates = [timer for timer in live if fmt.serial_diff(timer.dl_lo, now) <= first]
    if all(timer.dl_lo == timer.dl_hi for timer in candidates):
        best = min(candidates, key=lambda timer: (fmt.serial_diff(timer.dl_lo, now), timer.slot))
        bench.check(deadline == best.dl_lo and slot_word & 0xFFFFF == best.slot,
                    f"root {deadline:#x}/{slot_word & 0xFFFFF:#x} at now {now:#x}, "
                    f"expected {best.dl_lo:#x}/{best.slot:#x}")
        return
    bench.check(any(timer.slot == slot_word & 0xFFFFF
                    and fmt.serial_diff(deadline, timer.dl_lo) >= 0
                    and fmt.serial_diff(timer.dl_hi, deadline) >= 0 for timer in candidates),
                f"root {deadline:#x}/{slot_word & 0xFFFFF:#x} at now {now:#x} is none of the earliest timers")


@pyuvm.test()
class TickWrap(UtmTest):
    """Timers before, at and after the wrap of now, with restarts and stops."""

    async def body(self, bench):
        await bench.bring_up(prescale=0, owners=[0, 1], quota=32, ring_log2=6, enable=False)
        geo = bench.geo
        other = 1 if geo.owners > 1 else 0

        # NOW refused while enabled and while a timer is live
        before = await bench.read_ok(fmt.REG_NOW)
        await bench.write_ok(fmt.REG_CTRL, 1)
        resp = await bench.write(fmt.REG_NOW, WRAP_START)
        bench.check(resp == SLVERR, f"NOW write while enabled answered {resp}")
        timer = (await bench.expect(0, fmt.START, fmt.OK, 0, 0, LONG)).handle
        await bench.write_ok(fmt.REG_CTRL, 0)
        resp = await bench.write(fmt.REG_NOW, WRAP_START)
        bench.check(resp == SLVERR, f"NOW write with a live timer answered {resp}")
        value = await bench.read_ok(fmt.REG_NOW)
        bench.check(value == before, f"NOW reads {value:#x} after refused writes, held at {before:#x}")
        await bench.write_ok(fmt.REG_CTRL, 1)
        await bench.expect(0, fmt.STOP, fmt.OK, 0, timer)
        await bench.write_ok(fmt.REG_CTRL, 0)
        await bench.quiesce()

        # NOW accepted while disabled and idle
        await bench.write_ok(fmt.REG_NOW, WRAP_START)
        await bench.set_prescale(0)
        bench.check(bench.time.value == WRAP_START, f"NOW reads {bench.time.value:#x} after its write")
        await bench.write_ok(fmt.REG_CTRL, 1)

        # deadlines on both sides of the wrap, placed while time is held
        targets = [0xFFFFFF40, 0xFFFFFF80, 0xFFFFFFC0, 0xFFFFFFF0, 0xFFFFFFFF, 0xFFFFFFFF,
                   0, 0, 1, 0x20, 0x80, 0x200, 0x200]
        timers = {}
        for index, deadline in enumerate(targets):
            owner = other if index % 2 else 0
            rsp = await bench.expect(index % geo.ports, fmt.START, fmt.OK, owner, 0,
                                     (deadline - WRAP_START) & fmt.MASK32, index)
            timers.setdefault(deadline, []).append(rsp.handle)
        now = await hold_time(bench)
        await check_root_serial(bench, now)

        # restarts across the wrap in both directions, and a stop
        await bench.set_prescale(WRAP_PRESCALE)
        owner_of = {handle: bench.model.timers[handle].owner
                    for handles in timers.values() for handle in handles}
        for handle, duration in ((timers[0xFFFFFFF0][0], 0x140), (timers[0x200][0], 0x60)):
            await bench.expect(1 % geo.ports, fmt.RESTART, fmt.OK, owner_of[handle], handle, duration)
        handle = timers[0xFFFFFFC0][0]
        await bench.expect(0, fmt.STOP, fmt.OK, owner_of[handle], handle)

        # root with live timers on both sides
        await wait_now(bench, 0xFFFFFF90)
        now = await hold_time(bench)
        await check_root_serial(bench, now)
        await bench.set_prescale(WRAP_PRESCALE)

        # commands in the last ticks before the wrap
        await wait_now(bench, 0xFFFFFFF8)
        handle = timers[0x80][0]
        await bench.expect(0, fmt.RESTART, fmt.OK, owner_of[handle], handle, 6)
        await bench.expect(2 % geo.ports, fmt.START, fmt.OK, 0, 0, 0x10, 0x100)
        await bench.expect(3 % geo.ports, fmt.START, fmt.OK, other, 0, 0, 0x101)

        # commands after the wrap
        await wait_now(bench, 4)
        handle = timers[0x200][1]
        await bench.expect(0, fmt.STOP, fmt.OK, owner_of[handle], handle)
        handle = timers[0x20][0]
        await bench.expect(1 % geo.ports, fmt.RESTART, fmt.OK, owner_of[handle], handle, 0x30)
        await bench.expect(0, fmt.START, fmt.OK, other, 0, 0x20, 0x102)

        await bench.expire_all()
        await bench.quiesce()

        # every timer ended, with events on both sides of the wrap
        ends = {}
        for timer in bench.model.timers.values():
            ends.setdefault(timer.state, []).append(timer.dl_lo)
        bench.check(set(ends) == {"fired", "stopped"} and len(ends["stopped"]) == 3,
                    f"timer ends { {state: len(values) for state, values in ends.items()} }")
        for deadline in (0xFFFFFF40, 0xFFFFFFFF, 0, 1):
            bench.check(deadline in ends["fired"], f"no event with deadline {deadline:#x}")
        bench.check(any(0x20 <= deadline < 0x100 for deadline in ends["fired"]),
                    "no event after the first ticks past the wrap")


async def next_tick(bench, value, earliest, latest, what):
    """Poll NOW around the tick that must follow value, and check that it
    falls in [earliest, latest]. Reads start 64 cycles before the earliest
    cycle, back to back, so the tick is bracketed to a few cycles."""
    if bench.cycle < earliest - 64:
        await bench.cycles(earliest - 64 - bench.cycle)
    seen = None
    while True:
        before, after, now = await bench._sample_now()
        if now != value:
            break
        seen = before
        bench.check(bench.cycle < latest + 256, f"{what}: NOW still {value:#x} at cycle {bench.cycle}, "
                                                f"tick due by cycle {latest}")
    bench.check(now == (value + 1) & fmt.MASK32, f"{what}: NOW went from {value:#x} to {now:#x}")
    bench.check(seen is not None, f"{what}: NOW already {now:#x} at cycle {before}, "
                                  f"tick due from cycle {earliest}")
    # the tick fell after the last read that showed value and by the first
    # read that showed the next value
    bench.log.info("%s: tick between cycles %d and %d, expected between %d and %d",
                   what, seen, after, earliest, latest)
    bench.check(after >= earliest - 1 and seen <= latest + 1,
                f"{what}: tick between cycles {seen} and {after}, expected between "
                f"{earliest} and {latest}")
    return seen, after


@pyuvm.test()
class TickRestart(UtmTest):
    """A NOW or PRESCALE write restarts the count towards the next tick."""

    async def body(self, bench):
        await bench.bring_up(prescale=0, owners=[0], quota=16, ring_log2=4, enable=False)

        # NOW holds its written value for exactly PRESCALE cycles
        period = 1500
        await bench.set_prescale(period)
        await bench.cycles(bench.random.randrange(period))
        value = 0x7FFFFFF0
        first = bench.cycle
        await bench.write_ok(fmt.REG_NOW, value)
        last = bench.cycle
        await next_tick(bench, value, first + period, last + period, "NOW write")
        bench.time.restart(period, first, last, value)
        await bench.calibrate()

        # a new PRESCALE counts from its write, not from the last tick
        for old, new in ((1500, 2000), (2000, 700), (0, 900)):
            await bench.set_prescale(old)
            if old:
                # two thirds into a period of the old value
                tick = bench.time.t_hi
                while tick + old <= bench.cycle:
                    tick += old
                wait = tick + 2 * old // 3 - bench.cycle
                if wait < 0:
                    wait += old
                await bench.cycles(max(wait, 1))
            else:
                await bench.cycles(bench.random.randrange(100, 600))
            value = await bench.read_ok(fmt.REG_NOW)
            first = bench.cycle
            await bench.write_ok(fmt.REG_PRESCALE, new)
            last = bench.cycle
            bench.prescale = new
            held = await bench.read_ok(fmt.REG_NOW)
            bench.check(held == value, f"PRESCALE {old} to {new}: NOW moved from {value:#x} to "
                                       f"{held:#x} across the write")
            await next_tick(bench, value, first + new, last + new, f"PRESCALE {old} to {new}")
            bench.time.restart(new, first, last, value)
            await bench.calibrate()

        # timers still fire on the time base set above
        await bench.set_prescale(16)
        await bench.write_ok(fmt.REG_CTRL, 1)
        await start_many(bench, 6, 0, 20)
        await bench.expire_all()
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Occupancy, quota and rings
# ----------------------------------------------------------------------------

@pyuvm.test()
class FullOccupancy(UtmTest):
    """Every slot live, quota exhausted, then FULL, QUOTA and recovery."""

    watchdog_cycles = 1_500_000

    async def body(self, bench):
        await bench.reset()
        geo = fmt.Geometry.from_register(await bench.read_ok(fmt.REG_GEOMETRY))
        owners = [0] if geo.owners == 1 else [0, 1]
        log2 = max(4, (geo.slots - 1).bit_length())
        await bench.bring_up(prescale=1 << 12, owners=owners, quota=geo.slots, ring_log2=log2)
        await start_many(bench, geo.slots, 0, LONG)
        bench.check(bench.model.live_count() == geo.slots, "every slot is live")
        if len(owners) > 1:
            await bench.expect(0, fmt.START, fmt.FULL, 1, 0, 10)
            await bench.expect(0, fmt.START, fmt.FULL, 1, 0, 10)
        await bench.expect(0, fmt.START, fmt.QUOTA, 0, 0, 10)
        handles = bench.live_handles(0)
        victim = handles[bench.random.randrange(len(handles))]
        await bench.expect(0, fmt.STOP, fmt.OK, 0, victim)
        owner = owners[-1]
        fresh = (await bench.expect(0, fmt.START, fmt.OK, owner, 0, 50)).handle
        bench.check(fmt.handle_slot(fresh) == fmt.handle_slot(victim),
                    "the only free slot is handed out")
        await bench.quiesce()
        if len(owners) > 1:
            await bench.expect(0, fmt.START, fmt.FULL, 1, 0, 10)
        for handle in bench.live_handles()[: geo.slots // 4]:
            bench.send(bench.random.randrange(geo.ports), fmt.STOP,
                       bench.model.timers[handle].owner, handle)
        await bench.drain()
        await bench.quiesce()


@pyuvm.test()
class GenerationWrap(UtmTest):
    """One slot handed out 4,098 times, so its generation wraps through 0."""

    watchdog_cycles = 2_000_000

    async def body(self, bench):
        await bench.bring_up(prescale=1 << 12, owners=[0], quota=16, ring_log2=4)
        geo = bench.geo
        await start_many(bench, geo.slots - 1, 0, LONG)
        live = {timer.slot for timer in bench.model.live.values()}
        slot = next(slot for slot in range(geo.slots) if slot not in live)

        # every other slot is live, so each START must take this one
        previous = None
        for round_number in range(fmt.GEN_MOD + 2):
            rsp = await bench.expect(round_number % geo.ports, fmt.START, fmt.OK, 0, 0, LONG,
                                     round_number & 0xFFF)
            bench.check(fmt.handle_slot(rsp.handle) == slot,
                        f"START {round_number} took slot {fmt.handle_slot(rsp.handle):#x}, "
                        f"only slot {slot:#x} is free")
            if fmt.handle_gen(rsp.handle) in (0, 1, fmt.GEN_MOD - 1) and previous is not None:
                await bench.expect(0, fmt.STOP, fmt.STALE, 0, previous)
                await bench.expect(0, fmt.RESTART, fmt.STALE, 0, previous, 5)
            await bench.expect(round_number % geo.ports, fmt.STOP, fmt.OK, 0, rsp.handle)
            previous = rsp.handle
        bench.log.info("slot %#x handed out %d times, last handle %#010x",
                       slot, fmt.GEN_MOD + 2, previous)

        # a timer in the slot after the wrap fires with its own fields
        rsp = await bench.expect(0, fmt.START, fmt.OK, 0, 0, 3, 0xA5A)
        start = bench.cycle
        while bench.model.timers[rsp.handle].state == "live":
            bench.check(bench.cycle - start < 40_000,
                        f"timer {rsp.handle:#010x} of the wrapped slot did not fire")
            await bench.cycles(256)
        for handle in bench.live_handles():
            bench.send(bench.random.randrange(geo.ports), fmt.STOP, 0, handle)
        await bench.drain()
        await bench.quiesce()


@pyuvm.test()
class QuotaRace(UtmTest):
    """STARTs of one owner on every port at once a few units below its quota,
    with STOPs and a CONS_INDEX write in flight."""

    rounds = 40
    quota = 8

    async def body(self, bench):
        await bench.bring_up(prescale=8, owners=[0], quota=self.quota, ring_log2=4)
        ports = bench.geo.ports
        state = bench.model.owners[0]
        outcomes = {}
        for _ in range(self.rounds):
            for handle in bench.live_handles(0):
                bench.send(0, fmt.STOP, 0, handle)
            await bench.drain()
            while state.unconsumed:
                await bench.cycles(64)
                await bench.consume(0)

            # count a few units below the quota, some of them in events
            free = bench.random.randrange(0, 3)
            fired = bench.random.randrange(0, 3)
            for index in range(self.quota - free):
                duration = 1 if index < fired else LONG
                await bench.expect(0, fmt.START, fmt.OK, 0, 0, duration, index)
            while len(state.completed) < state.issued or state.issued < fired \
                    or state.wb_acked < state.issued:
                await bench.cycles(32)

            # race
            stops = bench.live_handles(0)[:bench.random.randrange(0, 2)]
            before = dict(bench.model.status_seen)
            for port in range(ports):
                bench.send(port, fmt.START, 0, 0, LONG, 0x100 + port)
            for handle in stops:
                bench.send(bench.random.randrange(ports), fmt.STOP, 0, handle)
            consumed = await bench.consume(0) if fired else 0
            await bench.drain()

            passed = bench.model.status_seen.get((fmt.START, fmt.OK), 0) \
                - before.get((fmt.START, fmt.OK), 0)
            bench.check(passed <= free + len(stops) + consumed,
                        f"{passed} STARTs answered OK with {free} units free, "
                        f"{len(stops)} STOPs and {consumed} units of consumption in flight")
            key = (free, len(stops), consumed, passed)
            outcomes[key] = outcomes.get(key, 0) + 1
        bench.log.info("quota race (free, stops, consumed, OK): %s", outcomes)
        bench.log.info("model: %s", bench.model.stats)
        for handle in bench.live_handles(0):
            bench.send(0, fmt.STOP, 0, handle)
        await bench.drain()
        await bench.quiesce()


@pyuvm.test()
class RingToQuota(UtmTest):
    """A ring filled to its quota, index wrap modulo twice the size."""

    async def body(self, bench):
        await bench.bring_up(prescale=8, owners=[0], quota=16, ring_log2=4)
        for lap in range(3):
            for index in range(16):
                bench.send(index % bench.geo.ports, fmt.START, 0, 0, 20 + index // 4, lap)
            await bench.drain()
            await bench.expire_all(consume=False)
            await bench.quiesce(consume=False)
            count = await bench.owner_read(0, fmt.OWN_COUNT)
            bench.check(count == 16, f"COUNT {count} with a full ring")
            await bench.expect(0, fmt.START, fmt.QUOTA, 0, 0, 5)
            await bench.owner_write(0, fmt.OWN_CONS_INDEX,
                                    (bench.model.owners[0].consumed + 17) % 32, expect=False)
            taken = await bench.consume(0, 5)
            bench.check(taken == 5, "five events consumed")
            count = await bench.owner_read(0, fmt.OWN_COUNT)
            bench.check(count == 11, f"COUNT {count} after consuming five")
            await bench.consume(0)
            await bench.quiesce()


@pyuvm.test()
class ConsumerIndexBits(UtmTest):
    """CONS_INDEX values with bits at or above bit k + 1 are refused, even
    where their low bits would be a legal index."""

    async def body(self, bench):
        await bench.bring_up(prescale=8, owners=[0], quota=16, ring_log2=4)
        state = bench.model.owners[0]
        for lap in range(3):
            for index in range(6):
                bench.send(index % bench.geo.ports, fmt.START, 0, 0, 10 + index, lap)
            await bench.drain()
            await bench.expire_all(consume=False)
            await bench.quiesce(consume=False)
            consumed = state.consumed % state.modulus
            produced = (consumed + state.unconsumed) % state.modulus
            for value in (produced + state.modulus, consumed + state.modulus,
                          (consumed + 1) % state.modulus | 1 << 31, produced | 1 << 5 + lap):
                await bench.owner_write(0, fmt.OWN_CONS_INDEX, value, expect=False)
            count = await bench.owner_read(0, fmt.OWN_COUNT)
            bench.check(count == state.count, f"COUNT {count} after refused CONS_INDEX writes, "
                                              f"model {state.count}")
            if bench.model.irq_required(0, bench.cycle):
                bench.check(int(bench.dut.irq_event.value) & 1,
                            "irq_event[0] cleared by refused CONS_INDEX writes")

            # an accepted write that consumes nothing still clears the interrupt
            await bench.owner_write(0, fmt.OWN_CONS_INDEX, consumed, expect=True)
            await bench.cycles(4)
            bench.check(not int(bench.dut.irq_event.value) & 1,
                        "irq_event[0] still high after a CONS_INDEX write of the same index")
            await bench.consume(0, 2 + lap)
            await bench.quiesce(consume=False)
        await bench.consume(0)
        await bench.quiesce()


@pyuvm.test()
class RingRegisters(UtmTest):
    """Ring registers change only while disabled with a zero count."""

    async def body(self, bench):
        await bench.bring_up(prescale=8, owners=[0], quota=16, ring_log2=5)
        handle = (await bench.expect(0, fmt.START, fmt.OK, 0, 0, 30)).handle
        await bench.owner_write(0, fmt.OWN_RING_SIZE, 6)
        await bench.owner_write(0, fmt.OWN_CTRL, 0, expect=True)
        await bench.expire_all(consume=False)
        await bench.quiesce(consume=False)
        await bench.owner_write(0, fmt.OWN_RING_SIZE, 6, expect=False)
        await bench.owner_write(0, fmt.OWN_PROD_ADDR_LO, 0x40, expect=False)
        await bench.consume(0)
        await bench.owner_write(0, fmt.OWN_RING_SIZE, 6, expect=True)
        for offset in (fmt.OWN_PROD_INDEX, fmt.OWN_CONS_INDEX):
            value = await bench.owner_read(0, offset)
            bench.check(value == 0, f"index {offset:#x} reads {value} after a ring change")
        await bench.owner_write(0, fmt.OWN_CTRL, 0xFF01, expect=True)
        await start_many(bench, 10, 0, 25)
        await bench.quiesce()


@pyuvm.test()
class Interrupts(UtmTest):
    """Moderation by count and by ticks, cleared by CONS_INDEX."""

    async def body(self, bench):
        await bench.bring_up(prescale=8, owners=[0, 1], quota=32, ring_log2=6)
        geo = bench.geo
        await bench.owner_write(0, fmt.OWN_MODERATION, 4, expect=True)
        await bench.owner_write(1, fmt.OWN_MODERATION, 8 | 400 << 16, expect=True)
        for count in (3, 1, 4, 9):
            await start_many(bench, count, 0, 5)
            await bench.expire_all(consume=False)
            await bench.quiesce(consume=False)
            await bench.cycles(16)
            await bench.consume(0)
            await bench.cycles(4)
            bench.check(not (int(bench.dut.irq_event.value) & 1), "irq_event[0] cleared")
        if geo.owners > 1:
            await start_many(bench, 1, 1, 5)
            await bench.expire_all(consume=False)
            await bench.quiesce(consume=False)
            bench.check(not (int(bench.dut.irq_event.value) >> 1) & 1, "irq_event[1] before timeout")
            await bench.cycles(420 * 8)
            bench.check((int(bench.dut.irq_event.value) >> 1) & 1, "irq_event[1] after timeout")
            await bench.consume(1)
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

@pyuvm.test()
class ResetInTraffic(UtmTest):
    """Reset in mid-traffic, an access in the first cycle after, and restart."""

    async def body(self, bench):
        await bench.bring_up(prescale=4, quota=32, ring_log2=6)
        mix = Mix(durations=(20, 400), short=0.3)
        for round_number in range(2):
            traffic = Traffic(bench, mix)
            await traffic.run(400 + 300 * round_number)
            await bench.cycles(bench.random.randrange(50))
            old = [(handle, bench.model.timers[handle].owner) for handle in bench.live_handles()[:8]]

            # reset with commands, fills and events in flight
            bench.dut.rst_n.value = 0
            bench.streams.flush()
            bench.model = None
            await bench.cycles(5)
            await SimTimer(3, unit="ns")
            bench.dut.rst_n.value = 1
            bench.dut.s_axil_araddr.value = fmt.REG_ID
            bench.dut.s_axil_arvalid.value = 1
            first = bench.cycle
            while True:
                await RisingEdge(bench.dut.clk)
                if int(bench.dut.s_axil_arready.value):
                    bench.dut.s_axil_arvalid.value = 0
                    break
                bench.check(bench.cycle - first < 32, "first register read never accepted")
            reply = await bench.axil.read_if.r_channel.recv()
            bench.check(int(reply.rdata) == fmt.ID_VALUE and int(reply.rresp) == 0,
                        f"first read after reset returned {int(reply.rdata):#x}")
            bench.check(not int(bench.dut.s_cmd_tready.value), "command port ready before ENABLE")
            now = await bench.read_ok(fmt.REG_NOW)
            bench.check(now < 64, f"NOW reads {now} right after reset")

            await bench.bring_up(prescale=4, quota=32, ring_log2=6)
            for handle, owner in old:
                await bench.expect(0, fmt.STOP, fmt.STALE, owner, handle)
            traffic = Traffic(bench, mix)
            await traffic.run(300)
            await bench.drain()
            await bench.quiesce()


@pyuvm.test()
class PowerOnReset(UtmTest):
    """Bring-up from the simulator's random start state and a few timers.
    Its target fixes the seed at one whose start state holds a valid output
    high under a reset that is already asserted at time 0."""

    async def body(self, bench):
        await bench.bring_up(prescale=4, owners=[0], quota=16, ring_log2=4)
        await start_many(bench, 8, 0, 20)
        await bench.expire_all()
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Smoke test for the large builds
# ----------------------------------------------------------------------------

@pyuvm.test()
class Smoke(UtmTest):
    """Bring-up, a few timers of every kind and quiescence."""

    async def body(self, bench):
        owners = sorted({0, len(bench.dut.irq_event) - 1})
        await bench.bring_up(prescale=4, owners=owners, quota=16, ring_log2=5)
        traffic = Traffic(bench, Mix(durations=(20, 300), faults=0.05, stale=0.1, foreign=0.1),
                          owners=owners)
        await traffic.run(300)
        await bench.drain()
        await bench.quiesce()
