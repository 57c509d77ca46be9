# ============================================================================
# test_expiry.py
# Expiry against misses, fences, flushes and resets
# ============================================================================

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge, Timer as SimTimer

from bench import OKAY, RING_REGION, RING_SPAN, SLVERR, size
from env import UtmTest
from stimulus import LiveTraffic, Mix, ReadLog, Traffic, fill_to, start_many
from utm_model import formats as fmt

LONG = 1_000_000
TICK = 384
SUMMARY = "expiry.txt"

open(SUMMARY, "w").close()

# Outputs that must stay low while rst_n is asserted
RESET_LOW = ("s_cmd_tready", "m_rsp_tvalid",
             "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
             "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready",
             "s_axil_rvalid")


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

def block_of(bench, timer):
    return timer.slot // bench.geo.d


def by_block(bench):
    blocks = {}
    for timer in bench.model.live.values():
        blocks.setdefault(block_of(bench, timer), []).append(timer)
    for timers in blocks.values():
        timers.sort(key=lambda timer: timer.slot)
    return blocks


async def spread(bench, owners, blocks, per_block, limit):
    """START long timers until enough blocks hold per_block of them."""
    sent = 0
    while sent < limit:
        full = [block for block, timers in by_block(bench).items() if len(timers) >= per_block]
        if len(full) >= blocks:
            break
        for index in range(min(32, limit - sent)):
            port = index % bench.geo.ports
            owner = owners[(sent + index) % len(owners)]
            bench.send(port, fmt.START, owner, 0, LONG + bench.random.randrange(1000),
                       bench.random.getrandbits(12))
        sent += min(32, limit - sent)
        await bench.drain()
    return by_block(bench)


def pick_blocks(bench, blocks, count, per_block, avoid=()):
    chosen = [block for block in sorted(blocks, key=lambda item: -len(blocks[item]))
              if len(blocks[block]) >= per_block and block not in avoid]
    return chosen[:count]


async def hold(bench):
    """Hold time; returns the held value of now."""
    await bench.set_prescale(0)
    return bench.time.value


async def set_deadline(bench, timer, deadline, port=0):
    """RESTART a timer to an exact deadline while time is held."""
    duration = (deadline - bench.time.value) & fmt.MASK32
    return await bench.expect(port, fmt.RESTART, fmt.OK, timer.owner, timer.handle, duration)


async def push_out(bench, targets, fillers, since, rounds=10):
    """Touch filler blocks until every target block has been written back.

    Every target was written last at the cycle that since gives for it (a
    dictionary or one cycle for all), so its eviction shows as a later leaf
    write. Returns the targets that are still resident.
    """
    mark = since if isinstance(since, dict) else {block: since for block in targets}
    left = {block for block in targets if bench.leaf_writes.get(block, 0) <= mark[block]}
    blocks = by_block(bench)
    for _ in range(rounds):
        if not left:
            break
        for index, block in enumerate(fillers):
            timer = next((item for item in blocks.get(block, []) if item.state == "live"), None)
            if timer is not None:
                bench.send(index % bench.geo.ports, fmt.RESTART, timer.owner, timer.handle,
                           LONG + bench.random.randrange(1000))
        await bench.drain()
        await bench.cycles(bench.write_latency + 64)
        left = {block for block in left if bench.leaf_writes.get(block, 0) <= mark[block]}
    return left


def fillers_for(bench, blocks, avoid, count=None):
    count = 2 * bench.geo.cache_blocks if count is None else count
    return [block for block in blocks if block not in avoid][:count]


def arm_reads(bench, block, resp=OKAY, delay=0, count=4):
    """Answer the next reads of a block with resp after delay extra cycles.

    The lateness bound of events is stated for the memory's longest answer,
    so the model is given the delayed one at once, before it is seen.
    """
    if bench.model is not None:
        bench.model.read_latency = max(bench.model.read_latency, bench.read_latency + delay)
    address = bench.block_address(block)
    return bench.memory.inject("read", resp, address, address + bench.geo.block_bytes,
                               count=count, delay=delay)


async def wait_tick(bench, value, limit=200_000):
    """Wait until now has surely reached value."""
    start = bench.cycle
    while fmt.serial_diff(bench.time.now_range(bench.cycle)[0], value) < 0:
        bench.check(bench.cycle - start < limit, f"now never reached {value:#x}")
        await RisingEdge(bench.dut.clk)


async def wait_read(bench, block, after, limit):
    start = bench.cycle
    while bench.leaf_reads.get(block, -1) <= after:
        if bench.cycle - start >= limit:
            return None
        await RisingEdge(bench.dut.clk)
    return bench.leaf_reads[block]


async def wait_ended(bench, timers, limit, what):
    start = bench.cycle
    while any(timer.state == "live" for timer in timers):
        live = [hex(timer.handle) for timer in timers if timer.state == "live"]
        bench.check(bench.cycle - start < limit, f"{what}: {len(live)} still live after "
                                                 f"{limit} cycles, first {live[:4]}")
        await bench.cycles(32)
        await bench.consume_all()


async def errors_on(bench, owners, quota=128, ring_log2=7, prescale=16):
    await bench.bring_up(prescale=prescale, owners=owners, quota=quota, ring_log2=ring_log2)
    bench.check_counters = True
    await bench.write_ok(fmt.REG_IRQ_ENABLE, 1)


def clearing(bench):
    return any(fence.issued is not None and fence.end is None
               for episodes in bench.model.fences.values() for fence in episodes)


async def settle_lost(bench, limit=100_000):
    start = bench.cycle
    while clearing(bench) or any(timer.lost_due for timer in bench.model.frozen.values()
                                 if timer.state == "live"):
        bench.check(bench.cycle - start < limit, "LOST events still missing")
        await bench.cycles(64)
        await bench.consume_all()


def report(bench, line):
    bench.log.info(line)
    with open(SUMMARY, "a") as summary:
        summary.write(line + "\n")


def quantile(values, share):
    ordered = sorted(values)
    return ordered[min(len(ordered) - 1, int(len(ordered) * share))]


async def staged_expiry(bench, blocks_wanted, later=0, owners=(0, 1, 2, 3)):
    """Blocks with one timer due at T and, with later, one at T + later.

    Time is held while the deadlines are set and the blocks are pushed out
    of the cache. Returns the targets, the first and second timers, T, the
    blocks still resident and the cycle after which a read is a miss.
    """
    geo = bench.geo
    owners = [owner for owner in owners if owner < geo.owners]
    per_block = 2 if later else 1
    wanted = min(blocks_wanted, geo.blocks)
    fill = wanted + (2 * geo.cache_blocks if geo.cache_blocks <= 8 else 0)
    limit = geo.slots if wanted >= geo.blocks else min(geo.slots - geo.d, 64 * fill)
    blocks = await spread(bench, owners, fill, per_block, limit)
    targets = pick_blocks(bench, blocks, wanted, per_block)
    bench.check(len(targets) == wanted, f"only {len(targets)} blocks hold {per_block} timers")
    now = await hold(bench)
    deadline = (now + 8) & fmt.MASK32
    first, second = [], []
    touched = {}
    for index, block in enumerate(targets):
        timers = blocks[block]
        first.append(timers[0])
        await set_deadline(bench, timers[0], deadline, index % geo.ports)
        if later:
            second.append(timers[1])
            await set_deadline(bench, timers[1], (deadline + later) & fmt.MASK32,
                               (index + 1) % geo.ports)
        touched[block] = bench.cycle
    resident = set(targets)
    if geo.cache_blocks <= 8:
        resident = await push_out(bench, targets, fillers_for(bench, blocks, targets),
                                  touched)
    return targets, first, second, deadline, resident, bench.cycle


# ----------------------------------------------------------------------------
# Many blocks due on one tick
# ----------------------------------------------------------------------------

@pyuvm.test()
class BurstMisses(UtmTest):
    """Sixteen blocks due on one tick, pushed out of the cache first; then a
    later timer in each block must still fire."""

    watchdog_cycles = 600_000

    async def body(self, bench):
        await bench.bring_up(prescale=16, owners=[0, 1, 2, 3], quota=256, ring_log2=8)
        later = 3000
        targets, first, second, deadline, resident, mark = await staged_expiry(bench, 16, later)
        events = []
        bench.event_listeners.append(lambda owner, event, cycle: events.append((event, cycle)))

        await bench.set_prescale(1)
        due = bench.time.cycle_reaching(deadline)
        await wait_ended(bench, first, 100_000, "timers of the burst")
        burst = [cycle for event, cycle in events if event.deadline == deadline]
        misses = sum(1 for block in targets if bench.leaf_reads.get(block, -1) > mark)
        per_block = (max(burst) - due) / len(targets)
        report(bench, f"BurstMisses: {len(targets)} blocks due at cycle {due}, {len(resident)} "
                      f"left resident, {misses} read after the hold, first event "
                      f"{min(burst) - due} and last {max(burst) - due} cycles after the "
                      f"deadline, {per_block:.1f} cycles per block")

        await wait_ended(bench, second, 100_000, "later timers of the burst blocks")
        bench.check(all(timer.state == "fired" for timer in first + second),
                    "a timer of the burst blocks ended without its EXPIRED event")
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Fill error under a parked EXPIRE
# ----------------------------------------------------------------------------

@pyuvm.test()
class ParkedExpireFillError(UtmTest):
    """The fill that an EXPIRE waits on returns SLVERR: the block is fenced,
    its timers come out LOST at the fence clear, and other blocks expire in
    order meanwhile."""

    watchdog_cycles = 600_000

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1])
        geo = bench.geo
        blocks = await spread(bench, [0, 1], 6 + 2 * geo.cache_blocks, 3,
                              min(geo.slots - geo.d, 400))
        block = pick_blocks(bench, blocks, 1, 3)[0]
        others = [other for other in blocks if other != block][:5]
        now = await hold(bench)
        deadline = (now + 30) & fmt.MASK32
        victims = blocks[block]
        for timer in victims[:2]:
            await set_deadline(bench, timer, deadline)
        await set_deadline(bench, victims[2], (deadline + 6) & fmt.MASK32)
        touched = bench.cycle
        later = []
        for index, other in enumerate(others):
            timer = blocks[other][0]
            later.append(timer)
            await set_deadline(bench, timer, (deadline + 3 + 5 * index) & fmt.MASK32, index)
        fillers = fillers_for(bench, blocks, [block] + others)
        resident = await push_out(bench, [block], fillers, touched) \
            if geo.cache_blocks <= 8 else {block}
        mark = bench.cycle

        # the failing fill answers long after the deadline, so the EXPIRE
        # of the block parks on it
        rule = arm_reads(bench, block, SLVERR, delay=1500, count=1)
        await bench.set_prescale(16)
        due = bench.time.cycle_reaching(deadline)
        start = bench.cycle
        while bench.model.fence(block) is None:
            bench.check(bench.cycle - start < 20_000, f"block {block} never fenced")
            await bench.cycles(16)
        fenced = bench.model.fence(block).start
        issued = rule.hits[0][1] if rule.hits else None
        report(bench, f"ParkedExpireFillError: block {block} (resident {bool(resident)}) read at "
                      f"cycle {issued}, due at {due}, fenced at {fenced}")
        bench.check(fenced > due + 64, f"the failing fill of block {block} returned at cycle "
                                       f"{fenced}, before its EXPIRE could wait on it (due {due})")

        # FENCED meanwhile, and the other blocks keep expiring in order
        await bench.expect(0, fmt.STOP, fmt.FENCED, victims[2].owner, victims[2].handle)
        if len(victims) > 3:
            await bench.expect(1 % geo.ports, fmt.RESTART, fmt.FENCED, victims[3].owner,
                               victims[3].handle, 5)
        await wait_ended(bench, later, 50_000, "timers of other blocks")
        bench.check(all(timer.state == "fired" for timer in later),
                    "a timer of another block ended without its EXPIRED event")
        bench.check(all(timer.state == "live" for timer in victims),
                    f"a timer of fenced block {block} ended before its fence clear")
        await bench.quiesce()

        cleared = bench.cycle
        bench.check(await bench.fence_clear(block), f"block {block} not fenced in the model")
        await settle_lost(bench)
        bench.check(all(timer.state == "lost" and timer.end_cycle >= cleared for timer in victims),
                    f"timers of block {block}: {[timer.state for timer in victims]}, every one "
                    f"must end LOST after the fence clear")
        await bench.expect(0, fmt.STOP, fmt.STALE, victims[0].owner, victims[0].handle)
        await bench.clear_irq_error()
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Deadline T written into a block whose EXPIRE of T waits on a miss
# ----------------------------------------------------------------------------

@pyuvm.test()
class StartIntoParkedExpire(UtmTest):
    """RESTARTs and STARTs of duration 0 and 1 in the tick of T, while the
    EXPIRE of T of one block waits on its fill. Every other slot is live, so
    the STARTs can only take slots of that block."""

    watchdog_cycles = 1_500_000
    period = 256

    async def body(self, bench):
        await bench.reset()
        geo = fmt.Geometry.from_register(await bench.read_ok(fmt.REG_GEOMETRY))
        owners = list(range(min(geo.owners, 16)))
        quota = min(256, -(-geo.slots // len(owners)))
        log2 = max(4, (quota - 1).bit_length())
        await bench.bring_up(prescale=16, owners=owners, quota=quota, ring_log2=log2)
        if geo.slots > 4096:
            bench.fail(f"{geo.slots} slots are too many to fill in this test")
        blocks = await spread(bench, owners, geo.blocks, geo.d, geo.slots)
        bench.check(bench.model.live_count() == geo.slots,
                    f"{bench.model.live_count()} of {geo.slots} slots live")
        block = bench.random.randrange(geo.blocks)
        timers = blocks[block]
        other = (block + 1) % geo.blocks
        now = await hold(bench)
        deadline = (now + 6) & fmt.MASK32
        await set_deadline(bench, timers[0], deadline)
        await set_deadline(bench, blocks[other][0], (deadline + 1) & fmt.MASK32)

        # the STOPs leave the only free slots of the heap in the block
        freed = timers[-3:] if geo.d > 4 else timers[-1:]
        for timer in freed:
            await bench.expect(0, fmt.STOP, fmt.OK, timer.owner, timer.handle)
        touched = bench.cycle
        movers = [timer for timer in timers[1:] if timer not in freed][:2]
        fillers = [item for item in range(geo.blocks) if item not in (block, other)]
        fillers = bench.random.sample(fillers, min(len(fillers), 2 * geo.cache_blocks))
        resident = await push_out(bench, [block], fillers, touched) \
            if geo.cache_blocks <= 8 else {block}
        mark = bench.cycle
        arm_reads(bench, block, OKAY, delay=1500, count=4)
        await bench.set_prescale(self.period)
        await wait_tick(bench, deadline)
        read = await wait_read(bench, block, mark, 64)
        await bench.cycles(8)
        _, now_hi = bench.time.now_range(bench.cycle)
        bench.check(now_hi == deadline, f"tick {now_hi} already past {deadline} when the "
                                        f"commands were sent")

        sent = []
        for index, timer in enumerate(movers):
            bench.send(1 + index % (geo.ports - 1) if geo.ports > 1 else 0, fmt.RESTART,
                       timer.owner, timer.handle, index)
        for index in range(len(freed)):
            port = (3 + index) % geo.ports
            owner = freed[index].owner
            sent.append((port, bench.send(port, fmt.START, owner, 0, index % 2,
                                          0x700 + index).cookie))
        await bench.drain()
        landed = [bench.answers[(port, cookie)][0] for port, cookie in sent]
        inside = [rsp.handle for rsp in landed
                  if rsp.status == fmt.OK and fmt.handle_slot(rsp.handle) // geo.d == block]
        report(bench, f"StartIntoParkedExpire: block {block} (resident {bool(resident)}) read "
                      f"at cycle {read} for the tick of {deadline}, {len(inside)} of "
                      f"{len(landed)} STARTs took a slot of the block")
        bench.check(len(inside) == len(freed),
                    f"STARTs answered {[fmt.STATUS_NAMES.get(rsp.status) for rsp in landed]} "
                    f"with slots {[hex(fmt.handle_slot(rsp.handle)) for rsp in landed]}, the "
                    f"only free slots being in block {block}")
        fresh = [bench.model.timers[handle] for handle in inside]
        await wait_ended(bench, [timers[0]] + movers + fresh, 50_000,
                         "timers due in the tick of the parked EXPIRE")
        bench.check(all(timer.state == "fired" for timer in [timers[0]] + movers + fresh),
                    "a timer due in the tick of the parked EXPIRE did not fire")
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Flush, fence clear and reset against parked EXPIREs
# ----------------------------------------------------------------------------

@pyuvm.test()
class FlushParkedExpire(UtmTest):
    """Flush of an owner whose due timers wait on a fill behind their EXPIRE."""

    watchdog_cycles = 600_000

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1])
        geo = bench.geo
        blocks = await spread(bench, [0, 1], 4 + 2 * geo.cache_blocks, 4,
                              min(geo.slots - geo.d, 400))
        block = next((item for item in pick_blocks(bench, blocks, len(blocks), 4)
                      if {timer.owner for timer in blocks[item]} == {0, 1}), None)
        bench.check(block is not None, "no block holds timers of both owners")
        now = await hold(bench)
        deadline = (now + 10) & fmt.MASK32
        mine = [timer for timer in blocks[block] if timer.owner == 1]
        far = mine[len(mine) // 2:]
        for timer in blocks[block]:
            if timer not in far:
                await set_deadline(bench, timer, deadline)
        fillers = fillers_for(bench, blocks, [block])
        resident = await push_out(bench, [block], fillers, bench.cycle) \
            if geo.cache_blocks <= 8 else {block}
        mark = bench.cycle
        arm_reads(bench, block, OKAY, delay=2000, count=4)
        await bench.owner_write(1, fmt.OWN_CTRL, 0xFF00, expect=True)
        await bench.set_prescale(16)
        await wait_tick(bench, deadline)
        read = await wait_read(bench, block, mark, 300)
        bench.check(await bench.sweep(0x100 | 1), "flush refused")
        await bench.wait_sweep()
        ends = {}
        for timer in blocks[block]:
            ends.setdefault((timer.owner, timer.state), 0)
            ends[(timer.owner, timer.state)] += 1
        report(bench, f"FlushParkedExpire: block {block} (resident {bool(resident)}) read at "
                      f"cycle {read}, due at {bench.time.cycle_reaching(deadline)}, ends "
                      f"{sorted(ends.items())}")
        bench.check(all(timer.state == "fired" for timer in blocks[block] if timer.owner == 0),
                    "a timer of the other owner in the block did not fire")
        bench.check(all(timer.state == "flushed" for timer in far),
                    "a timer of the flushed owner that was not due was not flushed")
        await bench.quiesce()
        count = await bench.owner_read(1, fmt.OWN_COUNT)
        bench.check(count == 0, f"COUNT {count} after the flush")


@pyuvm.test()
class FenceClearParkedExpire(UtmTest):
    """FENCE_CLEAR written while the EXPIRE of the block waits on its fill:
    a no-op when the fill succeeds, and no unfence when the fill fails."""

    watchdog_cycles = 600_000

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1])
        geo = bench.geo
        blocks = await spread(bench, [0, 1], 4 + 2 * geo.cache_blocks, 3,
                              min(geo.slots - geo.d, 400))
        good, bad = pick_blocks(bench, blocks, 2, 3)
        now = await hold(bench)
        deadline = (now + 10) & fmt.MASK32
        touched = {}
        for block in (good, bad):
            for timer in blocks[block][:2]:
                await set_deadline(bench, timer, deadline)
            touched[block] = bench.cycle
        fillers = fillers_for(bench, blocks, [good, bad])
        resident = await push_out(bench, [good, bad], fillers, touched) \
            if geo.cache_blocks <= 8 else {good, bad}
        mark = bench.cycle
        arm_reads(bench, good, OKAY, delay=2000, count=4)
        rule = arm_reads(bench, bad, SLVERR, delay=2000, count=1)
        await bench.set_prescale(16)
        await wait_tick(bench, deadline)
        reads = [await wait_read(bench, block, mark, 300) for block in (good, bad)]
        await bench.cycles(32)

        # The clear of the failing block goes first, because the write of a
        # second clear is answered only when the first has left the window.
        answered = {}
        for block in (bad, good):
            bench.check(bench.model.fence(block) is None, f"block {block} fenced too early")
            resp = await bench.write(fmt.REG_FENCE_CLEAR, block)
            bench.check(resp == OKAY, f"FENCE_CLEAR of block {block} answered {resp}")
            answered[block] = bench.cycle
        fence = bench.model.fence(bad)
        report(bench, f"FenceClearParkedExpire: blocks {good} and {bad} (resident "
                      f"{sorted(resident)}) read at {reads}, clears answered at {answered}, "
                      f"block {bad} fenced at {fence.start if fence else None}")
        bench.check(fence is None or fence.start > answered[bad],
                    f"block {bad} was fenced at cycle {fence and fence.start}, before its "
                    f"clear was answered at {answered[bad]}")

        await wait_ended(bench, blocks[good][:2], 20_000, "due timers of the block that filled")
        bench.check(all(timer.state == "fired" for timer in blocks[good][:2]),
                    f"due timers of block {good} did not fire")
        start = bench.cycle
        while bench.model.fence(bad) is None:
            bench.check(bench.cycle - start < 20_000, f"block {bad} never fenced")
            await bench.cycles(16)
        bench.check(rule.hits, f"the fill of block {bad} was not failed")
        await bench.cycles(1000)
        bench.check(all(timer.state == "live" for timer in blocks[bad]),
                    f"a timer of block {bad} ended, although its clear came before the fence")
        await bench.expect(0, fmt.STOP, fmt.FENCED, blocks[bad][2].owner, blocks[bad][2].handle)
        timer = blocks[good][2]
        await bench.expect(0, fmt.STOP, fmt.OK, timer.owner, timer.handle)
        await bench.quiesce()

        bench.check(await bench.fence_clear(bad), f"block {bad} not fenced in the model")
        await settle_lost(bench)
        bench.check(all(timer.state == "lost" for timer in blocks[bad]),
                    f"timers of block {bad} did not end LOST at the second clear")
        await bench.clear_irq_error()
        await bench.quiesce()


async def watch_reset(bench, failures):
    """Sample every ready and valid output in each cycle of reset."""
    dut = bench.dut
    while not int(dut.rst_n.value):
        await FallingEdge(dut.clk)
        if int(dut.rst_n.value):
            break
        for name in RESET_LOW:
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value):
                failures.append(f"{name} {value} at cycle {bench.cycle} in reset")


@pyuvm.test()
class ResetParkedExpires(UtmTest):
    """Reset while EXPIREs wait on fills and commands are in flight, then a
    command beat and a register read offered in the first cycle after it."""

    watchdog_cycles = 600_000

    async def body(self, bench):
        await bench.bring_up(prescale=16, owners=[0, 1, 2, 3], quota=128, ring_log2=7)
        geo = bench.geo
        targets, first, _, deadline, resident, mark = await staged_expiry(bench, 4)
        for block in targets:
            arm_reads(bench, block, OKAY, delay=3000, count=4)
        await bench.set_prescale(16)
        await wait_tick(bench, deadline)
        waiting = [block for block in targets
                   if await wait_read(bench, block, mark, 200) is not None]
        movers = [timer for timer in bench.model.live.values() if timer not in first][:8]
        for index, timer in enumerate(movers):
            bench.send(index % geo.ports, fmt.RESTART, timer.owner, timer.handle, LONG)
        await bench.cycles(6)
        old = [(timer.handle, timer.owner) for timer in first + movers]
        report(bench, f"ResetParkedExpires: {len(waiting)} of {len(targets)} due blocks read "
                      f"before the reset, {len(resident)} left resident, "
                      f"{bench.in_flight()} commands in flight")

        # reset, with every ready and valid output watched
        failures = []
        bench.dut.rst_n.value = 0
        bench.streams.flush()
        bench.model = None
        bench.memory.clear_errors()
        await SimTimer(1, unit="ns")
        for name in RESET_LOW:
            value = getattr(bench.dut, name).value
            if value.is_resolvable and int(value):
                failures.append(f"{name} {value} right after rst_n fell")
        task = cocotb.start_soon(watch_reset(bench, failures))
        await bench.cycles(6)
        await SimTimer(3, unit="ns")

        # a command and a register read offered in the first cycle after reset
        offered = bench.send(0, fmt.START, 0, 0, 20, 0x5A5)
        bench.dut.s_axil_araddr.value = fmt.REG_ID
        bench.dut.s_axil_arvalid.value = 1
        bench.dut.rst_n.value = 1
        await task
        bench.check(not failures, f"outputs high in reset: {failures[:4]}")
        first_cycle = bench.cycle
        while True:
            await RisingEdge(bench.dut.clk)
            if int(bench.dut.s_axil_arready.value):
                bench.dut.s_axil_arvalid.value = 0
                break
            bench.check(bench.cycle - first_cycle < 32, "first register read never accepted")
        reply = await bench.axil.read_if.r_channel.recv()
        bench.check(int(reply.rdata) == fmt.ID_VALUE and int(reply.rresp) == 0,
                    f"first read after reset returned {int(reply.rdata):#x}")
        bench.check(not int(bench.dut.s_cmd_tready.value), "command port ready before ENABLE")

        # the offered START waits until ENABLE, then is answered
        await bench.bring_up(prescale=16, owners=[0, 1, 2, 3], quota=128, ring_log2=7, reset=False)
        enabled = bench.cycle
        await bench.drain()
        rsp, accepted, _ = bench.answers[(0, offered.cookie)]
        bench.check(rsp.status == fmt.OK and accepted >= enabled - 8,
                    f"START offered at reset answered {fmt.STATUS_NAMES.get(rsp.status)}, "
                    f"accepted at cycle {accepted}, ENABLE written by cycle {enabled}")
        for handle, owner in old[:6]:
            await bench.expect(1 % geo.ports, fmt.STOP, fmt.STALE, owner, handle)
        await bench.expire_all()
        await bench.quiesce()
        bench.check(bench.model.timers[rsp.handle].state == "fired",
                    "the START offered at reset never fired")


# ----------------------------------------------------------------------------
# Pop gate full of parked inserts
# ----------------------------------------------------------------------------

@pyuvm.test()
class GateFullStart(UtmTest):
    """64 inserts wait on delayed fills, then a START of duration 0 just
    before a tick, two ticks before a timer of another block is due."""

    watchdog_cycles = 800_000
    period = 64

    async def body(self, bench):
        await bench.bring_up(prescale=16, owners=[0, 1], quota=256, ring_log2=8)
        geo = bench.geo
        blocks = await spread(bench, [0, 1], 20 + 2 * geo.cache_blocks, 4,
                              min(geo.slots - geo.d, 640))
        slow = pick_blocks(bench, blocks, 16, 4)
        rest = [block for block in blocks if block not in slow]
        bench.check(rest, "no block outside the slow ones")
        near = blocks[rest[0]][0]
        inserts = [timer for block in slow for timer in blocks[block][:4]]
        while len(inserts) < 64:
            inserts += inserts[:64 - len(inserts)]
        now = await hold(bench)
        deadline = (now + 8) & fmt.MASK32
        await set_deadline(bench, near, deadline)
        fillers = fillers_for(bench, blocks, slow + [rest[0]])
        if geo.cache_blocks <= 8:
            await push_out(bench, slow, fillers, bench.cycle, rounds=2)
        for block in slow:
            arm_reads(bench, block, OKAY, delay=4000, count=4)
        events = []
        bench.event_listeners.append(lambda owner, event, cycle: events.append((event, cycle)))
        await bench.set_prescale(self.period)

        # fill the gate two ticks ahead, then the START just before a tick
        await wait_tick(bench, (deadline - 4) & fmt.MASK32)
        ports = max(geo.ports - 1, 1)
        route = {}
        for index, timer in enumerate(inserts[:64]):
            port = route.setdefault(timer.handle, index % ports)
            bench.send(port, fmt.RESTART, timer.owner, timer.handle, LONG + index)
        await wait_tick(bench, (deadline - 2) & fmt.MASK32)
        tick = bench.time.cycle_reaching((deadline - 1) & fmt.MASK32)
        while bench.cycle < tick - 6:
            await RisingEdge(bench.dut.clk)
        start = bench.send(geo.ports - 1, fmt.START, 0, 0, 0, 0x123)
        await bench.drain(limit=100_000)
        port = geo.ports - 1
        rsp, accepted, answered = None, None, None
        for (key_port, cookie), value in bench.answers.items():
            if key_port == port and cookie == start.cookie:
                rsp, accepted, answered = value
        report(bench, f"GateFullStart: START offered at cycle {tick - 6}, tick of "
                      f"{(deadline - 1) & fmt.MASK32} at {tick}, accepted at {accepted}, "
                      f"answered at {answered}; the near timer fired at "
                      f"{near.end_cycle if near.state == 'fired' else 'not yet'}")
        ended = [near]
        if rsp is not None and rsp.status == fmt.OK:
            ended.append(bench.model.timers[rsp.handle])
        await wait_ended(bench, ended, 100_000, "the near timer and the START")
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Inserts around the tick of a due timer
# ----------------------------------------------------------------------------

GATE_PRESCALES = (1, 2, 3)
GATE_DURATIONS = (0, 1)
# cycles from the due timer's RESTART to its deadline
GATE_LEAD = 400


def gate_offsets(prescale):
    """Send cycles around the tick that brings now to T, from two ticks and
    a cycle before it to one tick after it."""
    return range(-2 * prescale - 1, prescale + 1)


def full_block_timer(bench):
    """A live timer of a block with every slot live, so that a START lands
    in another block."""
    full = [timers for block, timers in sorted(by_block(bench).items())
            if len(timers) == bench.geo.d]
    return bench.random.choice(full)[0] if full else None


def cold_timer(bench, avoid):
    """A live timer of a block that the cache does not hold."""
    held = set(bench.cached_lines())
    choices = [timers[-1] for block, timers in sorted(by_block(bench).items())
               if block not in held and block != avoid]
    return bench.random.choice(choices) if choices else None


async def root_deadline(bench, timer, limit=4000):
    """Deadline of the timer once the root shows it. The deadline is fixed
    in some cycle between acceptance and response, so the model knows it
    only as a range, and the sweep needs the exact tick. The root can still
    show the timer's old deadline for a few cycles after the response."""
    start = bench.cycle
    while bench.cycle - start < limit:
        slot = await bench.read_ok(fmt.REG_ROOT_SLOT)
        if slot >> 31 and slot & 0xFFFFF == timer.slot:
            deadline = await bench.read_ok(fmt.REG_ROOT_DL)
            if fmt.serial_diff(deadline, timer.dl_lo) >= 0 \
                    and fmt.serial_diff(timer.dl_hi, deadline) >= 0:
                return deadline
    bench.fail(f"the root did not show timer {timer.handle:#010x} with a deadline from "
               f"{timer.dl_lo:#x} to {timer.dl_hi:#x} within {limit} cycles")


async def gate_run(bench, prescale, opcode, duration, offset, parity, events):
    """One insert sent offset cycles from the latest cycle at which the tick
    that brings now to the due timer's deadline T can fall. Returns the
    acceptance cycle from that cycle and the deadline of the insert's event
    minus T."""
    due = full_block_timer(bench)
    bench.check(due is not None, "no full block left for the due timer")
    await bench.expect(0, fmt.RESTART, fmt.OK, due.owner, due.handle,
                       GATE_LEAD // prescale + parity)
    deadline = await root_deadline(bench, due)
    target = None
    if opcode == fmt.RESTART:
        target = cold_timer(bench, block_of(bench, due))
        bench.check(target is not None, "no block outside the cache for the RESTART")

    tick = bench.time.cycle_reaching(deadline)
    bench.check(tick + offset > bench.cycle + 2, f"prescale {prescale}: the due timer was "
                                                 f"set up after the send cycle")
    while bench.cycle < tick + offset - 1:
        await RisingEdge(bench.dut.clk)
    if target is None:
        cmd = bench.send(1, fmt.START, 1, 0, duration, 0x2A5)
    else:
        cmd = bench.send(1, fmt.RESTART, target.owner, target.handle, duration)
    key = (1, cmd.cookie)
    while key not in bench.answers:
        bench.check(bench.cycle - tick < 20_000, "no answer to the insert")
        await RisingEdge(bench.dut.clk)
    rsp, accepted, _ = bench.answers.pop(key)
    bench.check(rsp.status == fmt.OK, f"{fmt.OPCODE_NAMES[opcode]} of duration {duration} "
                                      f"answered {fmt.STATUS_NAMES.get(rsp.status)}")
    insert = bench.model.timers[rsp.handle]
    await wait_ended(bench, [due, insert], 40_000, "the due timer and the insert")

    bench.check(due.state == "fired" and insert.state == "fired",
                f"due timer {due.state}, insert {insert.state}")
    first, first_cycle = events[insert.handle]
    later, later_cycle = events[due.handle]
    distance = fmt.serial_diff(first.deadline, later.deadline)
    if distance < 0:
        bench.check(first_cycle < later_cycle,
                    f"prescale {prescale}: {fmt.OPCODE_NAMES[opcode]} of duration {duration} "
                    f"accepted {accepted - tick} cycles from the tick of {deadline:#x}: event "
                    f"of deadline {first.deadline:#x} written at cycle {first_cycle}, after "
                    f"the event of {later.deadline:#x} at {later_cycle}")
    await bench.consume_all()

    # refill the slot that the due timer left, to keep full blocks
    await start_many(bench, 1, owner=0, duration=LONG)
    return accepted - tick, distance


@pyuvm.test()
class GateSweepAtTick(UtmTest):
    """A START, and a RESTART of a timer in a block that the cache does not
    hold, of duration 0 or 1, sent in each cycle around the tick that makes
    another timer due, at PRESCALE 1, 2 and 3. An insert of an earlier
    deadline must have its event written first (R27)."""

    watchdog_cycles = 1_000_000

    async def body(self, bench):
        await bench.bring_up(prescale=16, owners=[0, 1], quota=1024, ring_log2=10)
        await start_many(bench, 960, owner=0, duration=LONG)
        events = {}

        def expired(owner, event, cycle):
            if event.status == fmt.EXPIRED:
                events[event.handle] = (event, cycle)

        bench.event_listeners.append(expired)
        runs = 0
        for prescale in GATE_PRESCALES:
            await bench.set_prescale(prescale)
            # The tick is known to a few cycles and the deadline is fixed a
            # few cycles after acceptance, so a first run finds the shift.
            accepted, distance = await gate_run(bench, prescale, fmt.START, 0, 0, 0, events)
            shift = distance * prescale - accepted
            for opcode in (fmt.START, fmt.RESTART):
                seen = []
                for duration in GATE_DURATIONS:
                    for offset in gate_offsets(prescale):
                        accepted, distance = await gate_run(bench, prescale, opcode, duration,
                                                            offset - shift, runs % 2, events)
                        seen.append((duration, accepted + shift, distance))
                        runs += 1
                name = fmt.OPCODE_NAMES[opcode]
                report(bench, f"GateSweepAtTick prescale {prescale} {name}, shift {shift}: "
                              f"(duration, acceptance from the tick, deadline minus T) {seen}")
                # the case of R27: fixed in the tick before T, due a tick earlier
                for wanted in (-1, 0):
                    bench.check(any(distance == wanted for duration, _, distance in seen
                                    if duration == 0),
                                f"prescale {prescale}: no {name} of duration 0 got a deadline "
                                f"{wanted} ticks from T")
        await bench.set_prescale(16)
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Timeliness with every port saturated
# ----------------------------------------------------------------------------

@pyuvm.test()
class SaturationTimeliness(UtmTest):
    """Short timers at the full rate of all ports, with a 1 us tick: events
    keep coming while the ports are full."""

    watchdog_cycles = 400_000
    commands = 800

    async def progress(self, bench, traffic, events):
        while True:
            await bench.cycles(4096)
            bench.log.info("cycle %d: %d answered, %d events, %d live", bench.cycle,
                           traffic.answered, len(events), bench.model.live_count())

    async def body(self, bench):
        await bench.bring_up(prescale=0, quota=64, ring_log2=6)
        geo = bench.geo
        owners = list(range(geo.owners))
        await spread(bench, owners, geo.blocks, 1, min(geo.slots // 4, 512))
        await bench.quiesce(consume=False)
        await bench.set_prescale(TICK)
        events = []

        written = []

        def lateness(owner, event, cycle):
            if event.status != fmt.EXPIRED:
                return
            written.append(cycle)
            if not bench.time.known or bench.prescale != TICK:
                return
            events.append((event.deadline, cycle - bench.time.cycle_reaching(event.deadline),
                           cycle))

        bench.event_listeners.append(lateness)
        traffic = LiveTraffic(bench, (1, 8), guard_ticks=2)
        progress = cocotb.start_soon(self.progress(bench, traffic, events))
        window = await traffic.run(warmup=100, measured=self.commands)
        progress.cancel()
        first_tick = bench.time.now_range(window.start_cycle)[1]
        last_tick = bench.time.now_range(window.end_cycle)[0]
        await bench.cycles(8 * TICK)
        bench.event_listeners.remove(lateness)
        due = [(late, cycle) for deadline, late, cycle in events
               if fmt.serial_diff(deadline, first_tick) >= 0
               and fmt.serial_diff(last_tick, deadline) >= 0]
        bench.check(due, "no event fell due while the ports were full")
        late = [value for value, _ in due]
        during = sum(1 for _, cycle in due if cycle <= window.end_cycle)
        flowing = sum(1 for cycle in written if window.start_cycle <= cycle <= window.end_cycle)
        within = 100.0 * sum(1 for value in late if value <= 2 * TICK) / len(late)
        report(bench, f"SaturationTimeliness: {window.commands} commands at one per "
                      f"{window.per_command:.1f} cycles on {geo.ports} ports, "
                      f"{window.fills:.3f} block reads per command, {len(due)} events due in "
                      f"ticks {first_tick} to {last_tick}, {during} of them and {flowing} "
                      f"events in all written while the window was open")
        report(bench, f"SaturationTimeliness: lateness in ticks: median "
                      f"{quantile(late, 0.5) / TICK:.2f}, 90% {quantile(late, 0.9) / TICK:.2f}, "
                      f"99% {quantile(late, 0.99) / TICK:.2f}, largest {max(late) / TICK:.2f}; "
                      f"{within:.2f}% within 2 ticks, {'met' if within >= 99.9 else 'MISSED'} "
                      f"against the 99.9% that is the target at half load")
        bench.check(flowing, "no EXPIRED event was written while the ports were full")
        await bench.quiesce(limit=600_000)


# ----------------------------------------------------------------------------
# Prefetched block moved out
# ----------------------------------------------------------------------------

@pyuvm.test()
class PrefetchMovedOut(UtmTest):
    """A block prefetched for its near deadline has its timers stopped or
    moved out; four other blocks must then fit the cache again."""

    watchdog_cycles = 600_000

    async def body(self, bench):
        await bench.bring_up(prescale=16, owners=[0, 1], quota=128, ring_log2=7)
        geo = bench.geo
        blocks = await spread(bench, [0, 1], 5 + geo.cache_blocks, 3,
                              min(geo.slots - geo.d, 400))
        block = pick_blocks(bench, blocks, 1, 3)[0]
        hot = [other for other in pick_blocks(bench, blocks, 5, 2, avoid=[block])][:4]
        timers = blocks[block]
        now = await hold(bench)
        deadline = (now + 3) & fmt.MASK32
        for timer in timers:
            await set_deadline(bench, timer, deadline)
        resident = await push_out(bench, [block], hot, bench.cycle) \
            if geo.cache_blocks <= 8 else {block}
        mark = bench.cycle
        await bench.set_prescale(TICK)
        due = bench.time.cycle_reaching(deadline)
        read = await wait_read(bench, block, mark, max(due - bench.cycle - 32, 1))
        report(bench, f"PrefetchMovedOut: block {block} (resident {bool(resident)}) due at "
                      f"cycle {due}, read at {read}")
        bench.check(read is not None or resident,
                    f"block {block} was not read in the tick before its deadline")

        # stop one timer and move the others out past the RESTARTs below
        bench.send(0, fmt.STOP, timers[0].owner, timers[0].handle)
        move = size(6, 20)
        later = (deadline + move) & fmt.MASK32
        for index, timer in enumerate(timers[1:]):
            bench.send(0, fmt.RESTART, timer.owner, timer.handle, move + index)
        await bench.drain()
        await bench.cycles(bench.read_latency)

        # four blocks round robin: a pinned line would make every pass miss
        reads = dict((other, bench.leaf_reads.get(other, -1)) for other in hot)
        start = bench.cycle
        first_reads = bench.memory.counts["reads"]
        commands = size(64, 160)
        for index in range(commands):
            other = hot[index % len(hot)]
            timer = next(item for item in blocks[other] if item.state == "live")
            bench.send(index % geo.ports, fmt.RESTART, timer.owner, timer.handle,
                       LONG + bench.random.randrange(1000))
            if index % 8 == 7:
                await bench.drain()
        await bench.drain()
        cycles = bench.cycle - start
        hot_reads = sum(1 for other in hot if bench.leaf_reads.get(other, -1) > reads[other])
        total = bench.memory.counts["reads"] - first_reads
        report(bench, f"PrefetchMovedOut: {commands} RESTARTs over blocks {hot} in {cycles} "
                      f"cycles, {total} block reads, {hot_reads} hot blocks read again")
        bench.check(total <= len(hot) + 2,
                    f"{total} block reads for {commands} RESTARTs over {len(hot)} blocks, at most "
                    f"{len(hot) + 2} once the moved block's line is free")
        await wait_tick(bench, (later + size(len(timers) + 2, 24)) & fmt.MASK32)
        await bench.quiesce()
        bench.check(timers[0].state == "stopped" and all(
            timer.state == "fired" for timer in timers[1:]),
            f"timers of block {block}: {[timer.state for timer in timers]}")


# ----------------------------------------------------------------------------
# Random short timers on every build
# ----------------------------------------------------------------------------

@pyuvm.test()
class RandomShortTimers(UtmTest):
    """Short timers on every port with misses, slow event write responses,
    random memory ready and a ring write error of one owner."""

    watchdog_cycles = 1_500_000
    commands = 1200

    async def body(self, bench):
        owners = list(range(min(len(bench.dut.irq_event), 8)))
        await errors_on(bench, owners=owners, quota=48, ring_log2=6, prescale=8)
        geo = bench.geo
        failing = owners[-1] if len(owners) > 1 else None
        if failing is not None:
            ring = RING_REGION + failing * RING_SPAN
            bench.memory.inject("write", SLVERR, ring, ring + RING_SPAN, count=1, rate=0.2)
        bench.memory.inject("write", OKAY, RING_REGION, RING_REGION + 64 * RING_SPAN,
                            count=None, rate=0.3, delay=300)
        bench.memory.ready_chance = 0.7
        bench.memory.jitter = 40
        mix = Mix(start=0.4, stop=0.25, restart=0.35, faults=0.02, stale=0.05, foreign=0.05,
                  durations=(1, 120), short=0.6)
        await Traffic(bench, mix, owners=owners).run(self.commands)
        await bench.drain()
        bench.memory.ready_chance = 1.0
        failed = failing is not None and bench.model.owners[failing].failed_at is not None
        if failed:
            await bench.cycles(16)
            await bench.confirm_disabled(failing)
        await bench.quiesce(limit=600_000)
        if failed:
            bench.check(await bench.sweep(0x100 | failing), "flush of the failed owner refused")
            await bench.wait_sweep()
            await bench.consume_all()
            await bench.quiesce()
        stats = bench.model.stats
        report(bench, f"RandomShortTimers: {stats['events']} events, {stats.get('lost', 0)} "
                      f"LOST, largest lateness {stats['late_max']} cycles, ring of owner "
                      f"{failing} failed {failed}, {bench.memory.counts['reads']} block reads")


# ----------------------------------------------------------------------------
# Groups of one deadline
# ----------------------------------------------------------------------------

# longest time from a deadline to each of its events in the group tests
GROUP_BOUND = 2 * TICK


def record_events(bench):
    """EXPIRED events as (event, cycle), in the order they are written."""
    events = []

    def seen(owner, event, cycle):
        if event.status == fmt.EXPIRED:
            events.append((event, cycle))

    bench.event_listeners.append(seen)
    return events


def reads_between(log, blocks, first, last):
    """Blocks of blocks with a read started inside [first, last]."""
    return sorted(block for block in blocks if log.started(block, first, last))


def group_figures(bench, events, deadline):
    """Due cycle of deadline, and the cycle and lateness of its events."""
    due = bench.time.cycle_reaching(deadline)
    cycles = [cycle for event, cycle in events if event.deadline == deadline]
    bench.check(cycles, f"no event of deadline {deadline:#x}")
    return due, cycles, [cycle - due for cycle in cycles]


def check_group(bench, name, deadline, events, count):
    due, cycles, late = group_figures(bench, events, deadline)
    bench.check(len(cycles) == count, f"{name}: {len(cycles)} events of deadline {deadline:#x}, "
                                      f"{count} timers set to it")
    return due, late


def check_bound(bench, name, late):
    bench.check(max(late) <= GROUP_BOUND,
                f"{name}: last event of the group written {max(late)} cycles after its "
                f"deadline, bound {GROUP_BOUND} (2 ticks)")


async def loaded(bench, avoid):
    """Random-handle traffic at the full rate of every port, on blocks
    other than avoid, until it is stopped."""
    traffic = LiveTraffic(bench, (LONG, LONG + 1000), depth=4)
    traffic.avoid = set(avoid)
    task = cocotb.start_soon(traffic.run(warmup=1, measured=1 << 30))
    return traffic, task


async def unload(bench, traffic, task):
    traffic.stop()
    await task
    await bench.drain()


async def group_setup(bench, count, later=()):
    """count blocks with one timer due at T and, for each offset in later,
    one more block with a timer due at T + offset, all pushed out of the
    cache with time held. Returns the blocks, timers and T."""
    geo = bench.geo
    await fill_to(bench, 1024, LONG)
    blocks = by_block(bench)
    chosen = pick_blocks(bench, blocks, count + len(later), 1)
    bench.check(len(chosen) == count + len(later), f"only {len(chosen)} blocks hold a timer")
    bench.random.shuffle(chosen)
    group, others = chosen[:count], chosen[count:]
    now = await hold(bench)
    deadline = (now + 8) & fmt.MASK32
    timers, next_timers = [], []
    touched = {}
    for index, block in enumerate(group):
        timers.append(blocks[block][0])
        await set_deadline(bench, blocks[block][0], deadline, index % geo.ports)
        touched[block] = bench.cycle
    for index, (block, offset) in enumerate(zip(others, later)):
        next_timers.append(blocks[block][0])
        await set_deadline(bench, blocks[block][0], (deadline + offset) & fmt.MASK32,
                           index % geo.ports)
        touched[block] = bench.cycle
    resident = await push_out(bench, chosen, fillers_for(bench, blocks, chosen), touched)
    bench.check(not resident, f"blocks {sorted(resident)} still held in the cache")
    return group, others, timers, next_timers, deadline


class GroupTest(UtmTest):
    watchdog_cycles = 1_500_000

    async def setup(self, bench):
        await bench.bring_up(prescale=0, quota=64, ring_log2=6)


@pyuvm.test()
class HeavyTick(GroupTest):
    """Sixteen blocks due on one tick, none held in the cache, with every
    port kept full of random-handle commands on other blocks."""

    blocks = 16
    load = True

    async def body(self, bench):
        await self.setup(bench)
        group, _, timers, _, deadline = await group_setup(bench, self.blocks)
        events = record_events(bench)
        log = ReadLog(bench)
        if self.load:
            traffic, task = await loaded(bench, group)
        mark = bench.cycle
        await bench.set_prescale(TICK)
        await wait_ended(bench, timers, 40 * TICK, "timers of the group")
        if self.load:
            commands = traffic.answered
            await unload(bench, traffic, task)
        due, late = check_group(bench, type(self).__name__, deadline, events, self.blocks)
        early = reads_between(log, group, mark, due - 1)
        missed = reads_between(log, group, due, due + max(late))
        log.close()
        load = (f"{commands} commands answered meanwhile at full rate" if self.load
                else "no commands")
        report(bench, f"{type(self).__name__}: {self.blocks} blocks due at cycle {due}, "
                      f"{len(missed)} read after the deadline and {len(early)} before it, first "
                      f"event {min(late)} and last {max(late)} cycles after the deadline "
                      f"(bound {GROUP_BOUND}), {load}")
        check_bound(bench, type(self).__name__, late)
        await bench.quiesce(limit=600_000)


@pyuvm.test()
class WideTick(HeavyTick):
    """Twenty-four blocks due on one tick, none held in the cache: more
    blocks than EXPIREs can be outstanding."""

    blocks = 24
    load = False


@pyuvm.test()
class GroupBeyondHeldMshrs(GroupTest):
    """Ten missing blocks due at T and four at T + 1 under saturating
    command misses. The group's misses outnumber the two MSHRs that
    commands cannot take, and the blocks of T + 1 are prefetched while
    the group waits (E8)."""

    async def body(self, bench):
        await self.setup(bench)
        group, others, timers, next_timers, deadline = await group_setup(
            bench, 10, later=(1, 1, 1, 1))
        events = record_events(bench)
        log = ReadLog(bench)
        traffic, task = await loaded(bench, group + others)
        mark = bench.cycle
        reads = bench.memory.counts["reads"]
        await bench.set_prescale(TICK)
        await wait_ended(bench, timers + next_timers, 40 * TICK, "timers of T and T + 1")
        commands = traffic.answered
        fills = bench.memory.counts["reads"] - reads
        await unload(bench, traffic, task)
        due, late = check_group(bench, "group of T", deadline, events, len(timers))
        _, late_next = check_group(bench, "group of T + 1", (deadline + 1) & fmt.MASK32, events,
                                   len(next_timers))
        last = due + max(late)
        missed = reads_between(log, group, due, last)
        early = reads_between(log, others, mark, last)
        log.close()
        report(bench, f"GroupBeyondHeldMshrs: {len(group)} blocks due at cycle {due}, "
                      f"{len(missed)} read after the deadline, last event {max(late)} cycles "
                      f"after it; {len(early)} of {len(others)} blocks of T + 1 read before the "
                      f"last event of T, whose own last event came {max(late_next)} cycles after "
                      f"T + 1; {commands} commands and {fills} block reads meanwhile")
        check_bound(bench, "group of T", late)
        check_bound(bench, "group of T + 1", late_next)
        bench.check(len(missed) > 2, f"only {len(missed)} blocks of the group missed, no more "
                                     f"than the held MSHRs")
        bench.check(early, "no block of T + 1 was read while the group of T was outstanding")
        await bench.quiesce(limit=600_000)


@pyuvm.test()
class RestartAfterPop(GroupTest):
    """A RESTART of duration 0 into a block whose EXPIRE of T has just run,
    while EXPIREs of T wait on slow fills of three other blocks (E9). The
    restarted timer fires once, at T, before a timer of T + 1."""

    async def body(self, bench):
        await bench.bring_up(prescale=0, owners=[0, 1, 2, 3], quota=128, ring_log2=7)
        geo = bench.geo
        blocks = await spread(bench, [0, 1, 2, 3], 8 + 2 * geo.cache_blocks, 2,
                              min(geo.slots - geo.d, 600))
        chosen = pick_blocks(bench, blocks, 5, 2)
        bench.check(len(chosen) == 5, f"only {len(chosen)} blocks hold two timers")
        home, slow, after = chosen[0], chosen[1:4], chosen[4]
        first, second = blocks[home][:2]
        now = await hold(bench)
        deadline = (now + 6) & fmt.MASK32
        await set_deadline(bench, first, deadline)
        touched = {}
        for index, block in enumerate(slow):
            await set_deadline(bench, blocks[block][0], deadline, 1 + index)
            touched[block] = bench.cycle
        await set_deadline(bench, blocks[after][0], (deadline + 1) & fmt.MASK32)
        touched[after] = bench.cycle
        await push_out(bench, slow + [after], fillers_for(bench, blocks, chosen), touched)

        # the home block last, so that it is held when T falls due
        await bench.expect(0, fmt.RESTART, fmt.OK, second.owner, second.handle, LONG)
        for block in slow:
            arm_reads(bench, block, OKAY, delay=1000, count=4)
        events = record_events(bench)
        await bench.set_prescale(TICK)
        start = bench.cycle
        while first.state == "live":
            bench.check(bench.cycle - start < 20 * TICK, "the home block's timer never fired")
            await RisingEdge(bench.dut.clk)
        fired = bench.cycle
        rsp = await bench.expect(0, fmt.RESTART, fmt.OK, second.owner, second.handle, 0)
        answered = bench.cycle
        waiting = [blocks[block][0] for block in slow if blocks[block][0].state == "live"]
        timers = [first, second, blocks[after][0]] + [blocks[block][0] for block in slow]
        await wait_ended(bench, timers, 40 * TICK, "timers of T and T + 1")
        restarted = [event for event, _ in events if event.handle == rsp.handle]
        report(bench, f"RestartAfterPop: block {home} fired at cycle {fired}, RESTART of "
                      f"duration 0 answered at {answered} with {len(waiting)} slow blocks of T "
                      f"still waiting, restarted timer fired at {second.end_cycle} with deadline "
                      f"{[hex(event.deadline) for event in restarted]} (T {deadline:#x})")
        bench.check(waiting, "every slow block of T had fired before the RESTART was answered")
        bench.check(second.state == "fired" and len(restarted) == 1
                    and restarted[0].deadline == deadline,
                    f"restarted timer {second.state} with {len(restarted)} events")
        await bench.quiesce(limit=600_000)


@pyuvm.test()
class GroupFlushFence(GroupTest):
    """Eight missing blocks due on one tick. At the tick one owner is
    flushed, and the fill of one block of the group answers SLVERR."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1], quota=256, ring_log2=8, prescale=0)
        geo = bench.geo
        blocks = await spread(bench, [0, 1], 10 + 2 * geo.cache_blocks, 3,
                              min(geo.slots - geo.d, 480))
        group = pick_blocks(bench, blocks, 8, 3)
        bench.check(len(group) == 8, f"only {len(group)} blocks hold three timers")
        mixed = [block for block in group if {timer.owner for timer in blocks[block][:2]} == {0, 1}]
        bench.check(mixed, "no block of the group holds timers of both owners")

        # the highest block is the last one that the walk lists before T
        fenced = max(group)
        shared = next((block for block in mixed if block != fenced), mixed[0])
        after = next(block for block in blocks if block not in group)
        now = await hold(bench)
        deadline = (now + 10) & fmt.MASK32
        touched = {}
        for index, block in enumerate(group):
            for timer in blocks[block][:2]:
                await set_deadline(bench, timer, deadline, index % geo.ports)
            touched[block] = bench.cycle
        late_timer = blocks[after][0]
        await set_deadline(bench, late_timer, (deadline + 3) & fmt.MASK32)
        touched[after] = bench.cycle
        resident = await push_out(bench, group + [after],
                                  fillers_for(bench, blocks, group + [after]), touched)
        bench.check(not resident, f"blocks {sorted(resident)} still held in the cache")
        await bench.owner_write(1, fmt.OWN_CTRL, 0xFF00, expect=True)

        period = 64
        await bench.set_prescale(period)
        await wait_tick(bench, (deadline - 1) & fmt.MASK32)
        due = bench.time.cycle_reaching(deadline)
        while bench.cycle < due - 8:
            await RisingEdge(bench.dut.clk)
        read_before = bench.leaf_reads.get(fenced, -1)
        rule = arm_reads(bench, fenced, SLVERR, count=1)
        await wait_tick(bench, deadline)
        bench.check(await bench.sweep(0x100 | 1), "flush refused")
        flushed = bench.cycle
        await bench.wait_sweep()
        start = bench.cycle
        while bench.model.fence(fenced) is None:
            bench.check(bench.cycle - start < 20_000, f"block {fenced} never fenced")
            await bench.cycles(16)
        fence = bench.model.fence(fenced).start
        others = [timer for block in group if block != fenced for timer in blocks[block][:2]]
        await wait_ended(bench, others + [late_timer], 40_000, "timers of the group")
        ends = {}
        for timer in others:
            ends[(timer.owner, timer.state)] = ends.get((timer.owner, timer.state), 0) + 1
        report(bench, f"GroupFlushFence: {len(group)} blocks due at cycle {due}, flush written "
                      f"at {flushed}, block {fenced} read at {rule.hits[0][1] if rule.hits else None} "
                      f"(before the tick {read_before}) and fenced at {fence}, ends of the other "
                      f"blocks' timers {sorted(ends.items())}")
        bench.check(rule.hits and fence >= due, f"block {fenced} was fenced at cycle {fence}, "
                                                f"before the group of cycle {due}")
        bench.check(all(timer.state == "fired" for timer in others if timer.owner == 0),
                    "a timer of the other owner in the group did not fire")
        bench.check(all(timer.state in ("fired", "flushed") for timer in others),
                    "a timer of the flushed owner neither fired nor was flushed")
        bench.check(any(timer.state == "flushed" for block in [shared] for timer in blocks[block]),
                    f"no timer of the flushed owner in block {shared} was flushed")
        bench.check(late_timer.state == "fired", "the timer of T + 3 did not fire")
        victims = blocks[fenced]
        bench.check(all(timer.state == "live" for timer in victims),
                    f"a timer of fenced block {fenced} ended before its fence clear")
        await bench.quiesce()

        bench.check(await bench.fence_clear(fenced), f"block {fenced} not fenced in the model")
        await settle_lost(bench)
        bench.check(all(timer.state == "lost" for timer in victims if timer.owner == 0),
                    f"timers of block {fenced}: {[timer.state for timer in victims]}")
        await bench.clear_irq_error()
        await bench.quiesce()
