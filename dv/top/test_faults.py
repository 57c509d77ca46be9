# ============================================================================
# test_faults.py
# Memory errors, fences, flushes and ordering corners of utm_top
# ============================================================================

import os

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer as SimTimer

from bench import DECERR, LEAF_BASE, OKAY, PROD_REGION, RING_REGION, RING_SPAN, SLVERR, size
from env import UtmTest
from stimulus import Mix, Traffic, start_many
from test_perf import fill_to
from utm_model import formats as fmt

LONG = 1_000_000


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

def timers_by_block(bench):
    blocks = {}
    for timer in bench.model.live.values():
        blocks.setdefault(timer.slot // bench.geo.d, []).append(timer)
    return blocks


def frozen_in(bench, block):
    return [timer for timer in bench.model.frozen.values()
            if timer.state == "live" and timer.slot // bench.geo.d == block]


async def evict(bench, block, rounds=12):
    """Write a timer of block, then touch other blocks until the block's
    writeback has been answered, so that its next access must read it."""
    timer = timers_by_block(bench)[block][0]
    await bench.expect(0, fmt.RESTART, fmt.OK, timer.owner, timer.handle,
                       LONG + bench.random.randrange(1000))
    before = bench.cycle
    for _ in range(rounds):
        blocks = timers_by_block(bench)
        others = [other for other in blocks if other != block]
        bench.random.shuffle(others)
        for index, other in enumerate(others[:3 * bench.geo.cache_blocks]):
            timer = blocks[other][0]
            bench.send(index % bench.geo.ports, fmt.RESTART, timer.owner, timer.handle,
                       LONG + bench.random.randrange(1000))
        await bench.drain()
        await bench.cycles(2 * bench.write_latency + 64)
        if bench.leaf_writes.get(block, 0) > before:
            return
    bench.fail(f"block {block} was never written back, so its next read cannot be forced")


async def fence_block(bench, block, resp=SLVERR):
    """Evict a block with live timers, fail its next read and fence it by a STOP."""
    for _ in range(4):
        await evict(bench, block)
        # a harvest or prefetch may have brought the block back already
        if bench.leaf_reads.get(block, 0) < bench.leaf_writes[block]:
            break
    bench.inject_block("read", block, resp)
    victim = timers_by_block(bench)[block][0]
    rsp = await bench.call(0, fmt.STOP, victim.owner, victim.handle)
    bench.check(rsp.status == fmt.FENCED,
                f"STOP in block {block} after a failed fill answered "
                f"{fmt.STATUS_NAMES.get(rsp.status, rsp.status)}, expected FENCED")
    return victim


def clearing(bench):
    return any(fence.issued is not None and fence.end is None
               for episodes in bench.model.fences.values() for fence in episodes)


async def settle_lost(bench, limit=100_000):
    """Wait until every fence clear has read its block and every LOST event
    that the model expects has been written."""
    start = bench.cycle
    while clearing(bench) or any(timer.lost_due for timer in bench.model.frozen.values()
                                 if timer.state == "live"):
        if bench.cycle - start >= limit:
            missing = [hex(timer.handle) for timer in bench.model.frozen.values()
                       if timer.state == "live" and timer.lost_due]
            open_clears = [(block, fence.start, fence.issued, fence.entered)
                           for block, episodes in bench.model.fences.items()
                           for fence in episodes if fence.issued is not None and fence.end is None]
            bench.fail(f"LOST events still missing after {limit} cycles: timers {missing[:6]}, "
                       f"clears without their read (block, fence, issued, answered) "
                       f"{open_clears[:4]}")
        await bench.cycles(64)
        await bench.consume_all()


async def errors_on(bench, owners=None, quota=128, ring_log2=7, prescale=16, reset=True):
    await bench.bring_up(prescale=prescale, owners=owners, quota=quota, ring_log2=ring_log2,
                         reset=reset)
    bench.check_counters = True
    await bench.write_ok(fmt.REG_IRQ_ENABLE, 1)


def frozen_chooser(share):
    """Aim a share of STOPs and RESTARTs at timers of fenced blocks."""
    def choose(traffic):
        frozen = [timer for timer in traffic.bench.model.frozen.values() if timer.state == "live"]
        if frozen and traffic.random.random() < share:
            return traffic.random.choice(frozen)
        return None
    return choose


# ----------------------------------------------------------------------------
# Fill errors and fence clear
# ----------------------------------------------------------------------------

@pyuvm.test()
class FillErrorLoad(UtmTest):
    """SLVERR on random fills under traffic on every port, then fence clears."""

    watchdog_cycles = 600_000

    async def body(self, bench):
        await errors_on(bench, quota=48, prescale=4)

        # a larger cache reads less often, so each read is likelier to fail
        rate = min(0.5, 0.03 * bench.geo.cache_blocks / 4)
        rule = bench.memory.inject("read", SLVERR, LEAF_BASE, LEAF_BASE + bench.geo.leaf_bytes,
                                   count=size(3, 12), rate=rate)
        traffic = Traffic(bench, Mix(start=0.35, stop=0.3, restart=0.35, faults=0.02, stale=0.1,
                                     foreign=0.05, durations=(50, 3000), short=0.15))
        traffic.chooser = frozen_chooser(0.1)
        await traffic.run(size(500, 4000))
        await bench.drain()
        bench.memory.clear_errors()
        fenced = sorted(block for block in bench.model.fences if bench.model.fence(block) is not None)
        bench.log.info("fill errors at %s, fenced blocks %s", rule.hits, fenced)
        bench.check(rule.hits, "no fill error was injected")
        await bench.quiesce()
        for block in fenced:
            bench.check(await bench.fence_clear(block), f"block {block} not fenced in the model")
        await settle_lost(bench)
        await bench.quiesce()
        await bench.clear_irq_error()
        await bench.quiesce()


@pyuvm.test()
class FillDecerr(UtmTest):
    """DECERR on a fill: FENCED statuses, the root without the block, log and interrupt."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1])
        await start_many(bench, 60, 0, LONG, spread=50_000)
        await start_many(bench, 20, 1, LONG, spread=50_000)
        blocks = timers_by_block(bench)
        block = max(blocks, key=lambda item: len(blocks[item]))
        await fence_block(bench, block, DECERR)
        for timer in frozen_in(bench, block)[:3]:
            await bench.expect(1 % bench.geo.ports, fmt.RESTART, fmt.FENCED, timer.owner,
                               timer.handle, 10)
        # the earliest timer of the fenced block would be the root otherwise
        timer = frozen_in(bench, block)[0]
        await bench.quiesce()
        await bench.expect(0, fmt.STOP, fmt.FENCED, timer.owner, timer.handle)
        await bench.expect(0, fmt.STOP, fmt.FENCED, timer.owner ^ 1, timer.handle)
        await bench.fence_clear(block)
        await settle_lost(bench)
        await bench.expect(0, fmt.STOP, fmt.STALE, timer.owner, timer.handle)
        await bench.quiesce()


@pyuvm.test()
class FenceClearCases(UtmTest):
    """FENCE_CLEAR of an open block, a clear whose read fails again, then a good clear."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1])
        await start_many(bench, 80, 0, LONG, spread=50_000)
        blocks = timers_by_block(bench)
        ordered = sorted(blocks, key=lambda item: -len(blocks[item]))
        block, other = ordered[0], ordered[1]
        await fence_block(bench, block)

        # an open block: nothing changes, its timers stay live
        bench.check(not await bench.fence_clear(other), f"block {other} fenced in the model")
        await bench.cycles(600)
        timer = blocks[other][0]
        await bench.expect(0, fmt.RESTART, fmt.OK, timer.owner, timer.handle, LONG)

        # the clear's read fails: still fenced, logged again
        bench.inject_block("read", block)
        await bench.fence_clear(block)
        victim = frozen_in(bench, block)[0]
        await bench.expect(0, fmt.STOP, fmt.FENCED, victim.owner, victim.handle)
        await bench.quiesce()
        bench.check(len(bench.model.mem_errors) == 2, "two fill errors logged in the model")
        await bench.clear_irq_error()
        await bench.quiesce()

        # a good clear: LOST in slot order, slots FREE, the block usable again
        lost = [timer.handle for timer in frozen_in(bench, block)]
        await bench.fence_clear(block)
        await bench.expect(0, fmt.STOP, fmt.STALE, victim.owner, victim.handle)
        await settle_lost(bench)
        bench.check(all(bench.model.timers[handle].state == "lost" for handle in lost),
                    "every ARMED timer of the cleared block ended LOST")
        await start_many(bench, 40, 1, LONG)
        await bench.quiesce()


@pyuvm.test()
class FenceReserved(UtmTest):
    """A block fenced while the allocator holds reserved slots of it, then cleared."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1])
        await start_many(bench, 70, 0, LONG, spread=50_000)
        latest = max(bench.model.live.values(), key=lambda timer: timer.created_cycle)
        block = latest.slot // bench.geo.d
        free = bench.geo.d - len(timers_by_block(bench)[block])
        bench.log.info("block %d of the latest START has %d slots not live", block, free)
        await fence_block(bench, block)
        await start_many(bench, 30, 1, LONG)
        await bench.quiesce()
        await bench.fence_clear(block)
        await settle_lost(bench)
        await start_many(bench, 60, 1, LONG)
        reused = [timer for timer in bench.model.live.values() if timer.slot // bench.geo.d == block]
        bench.log.info("%d new timers in the cleared block", len(reused))
        await bench.quiesce()


@pyuvm.test()
class FullFenced(UtmTest):
    """A fenced block holds the last free slots: STARTs answer FULL and never hang."""

    watchdog_cycles = 300_000

    async def body(self, bench):
        await errors_on(bench, owners=[0], quota=64, ring_log2=6, prescale=1 << 12)
        geo = bench.geo
        block = geo.blocks - 1
        bench.inject_block("read", block)
        results = []
        for index in range(geo.slots + 4):
            rsp = await bench.call(index % geo.ports, fmt.START, 0, 0, LONG, index, limit=20_000)
            results.append(rsp.status)
        fenced = bench.model.fence(block) is not None
        bench.log.info("statuses %s, block %d fenced %s", results, block, fenced)
        bench.check(fmt.FULL in results, "no START answered FULL with a fenced block")
        bench.check(results.count(fmt.OK) <= geo.slots - geo.d,
                    f"{results.count(fmt.OK)} STARTs answered OK with a fenced block")
        await bench.quiesce()
        await bench.fence_clear(block)
        await bench.cycles(2000)
        for index in range(geo.d + 2):
            await bench.call(0, fmt.START, 0, 0, LONG, index, limit=20_000)
        bench.check(bench.model.live_count() == geo.slots, "every slot live after the clear")
        await bench.quiesce()


@pyuvm.test()
class WritebackError(UtmTest):
    """SLVERR on the writeback of a block: LOST events, FENCED, zero and clear."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1])
        await start_many(bench, 60, 0, LONG, spread=50_000)
        await start_many(bench, 20, 1, LONG, spread=50_000)
        blocks = timers_by_block(bench)
        block = max(blocks, key=lambda item: len(blocks[item]))
        handles = [timer.handle for timer in blocks[block]]
        timer = blocks[block][0]
        rule = bench.inject_block("write", block)
        await evict(bench, block)
        bench.check(rule.hits, f"the writeback of block {block} was not failed")
        await settle_lost(bench)
        bench.check(all(bench.model.timers[handle].state == "lost" for handle in handles),
                    "every ARMED timer of the failed writeback ended LOST")
        await bench.expect(0, fmt.STOP, fmt.FENCED, timer.owner, timer.handle)
        await bench.quiesce()
        bench.zero_block(block)
        await bench.fence_clear(block)
        await bench.cycles(1000)
        await start_many(bench, 60, 1, LONG)
        await bench.quiesce()


@pyuvm.test()
class FenceAfterClear(UtmTest):
    """A FENCE_CLEAR answered while its block is open, then fenced by its writeback."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1])
        await start_many(bench, 70, 0, LONG, spread=50_000)

        # the block of the latest START is the likeliest to have slots in the stash
        latest = max(bench.model.live.values(), key=lambda timer: timer.created_cycle)
        block = latest.slot // bench.geo.d
        old, stopped, stop, answered = await clear_behind_failing_writeback(bench, block)
        bench.log.info("block %d holds %d timers", block, len(old))

        # STARTs ordered behind the clear
        cookies = [bench.send(port % bench.geo.ports, fmt.START, 1, 0, LONG, port).cookie
                   for port in range(12)]
        await bench.drain()
        handles = [bench.answers[(port % bench.geo.ports, cookie)][0].handle
                   for port, cookie in enumerate(cookies)]
        behind = [handle for handle in handles if fmt.handle_slot(handle) // bench.geo.d == block]
        bench.log.info("clear answered at cycle %d, %d of %d STARTs took a slot of block %d",
                       answered, len(behind), len(handles), block)

        # the writeback fails: the block is fenced after the clear was judged
        while bench.model.fence(block) is None:
            bench.check(bench.cycle - answered < 20_000, f"block {block} never fenced")
            await bench.cycles(64)
        bench.check(bench.leaf_writes[block] > answered,
                    f"block {block} fenced at cycle {bench.leaf_writes[block]}, before the "
                    f"clear was answered at {answered}")
        await bench.drain()
        status = bench.answers[(1 % bench.geo.ports, stop.cookie)][0].status
        bench.check(status == fmt.FENCED,
                    f"STOP waiting on the failed writeback answered "
                    f"{fmt.STATUS_NAMES.get(status, status)}, expected FENCED")
        await settle_lost(bench)
        bench.check(all(bench.model.timers[handle].state == "lost" for handle in old + behind),
                    f"every timer of block {block}, and every START behind the clear, ended LOST")

        # the clear judged the block open, so the fence stays
        await bench.cycles(1000)
        bench.check(bench.model.fence(block) is not None, f"block {block} unfenced in the model")
        await bench.expect(0, fmt.STOP, fmt.FENCED, stopped.owner, stopped.handle)
        for handle in behind[:2]:
            await bench.expect(0, fmt.RESTART, fmt.FENCED, 1, handle, LONG)
        await bench.quiesce()

        # zeroed by software, then cleared
        bench.zero_block(block)
        bench.check(await bench.fence_clear(block), f"block {block} not fenced in the model")
        await settle_lost(bench)
        await bench.expect(0, fmt.STOP, fmt.STALE, stopped.owner, stopped.handle)
        await start_many(bench, 40, 1, LONG)
        await bench.quiesce()


@pyuvm.test()
class ResetInFenceClear(UtmTest):
    """Reset while a fence clear waits for its read, then a clean bring-up."""

    async def body(self, bench):
        await errors_on(bench, owners=[0])
        await start_many(bench, 60, 0, LONG, spread=50_000)
        blocks = timers_by_block(bench)
        block = max(blocks, key=lambda item: len(blocks[item]))
        await fence_block(bench, block)
        bench.memory.read_latency = 1500
        bench.model.fence_clear_issued(block, bench.cycle)
        await bench.write(fmt.REG_FENCE_CLEAR, block)
        await bench.cycles(400)
        bench.dut.rst_n.value = 0
        bench.streams.flush()
        bench.model = None
        await bench.cycles(5)
        await SimTimer(3, unit="ns")
        bench.memory.read_latency = bench.read_latency
        await bench.bring_up(prescale=16, owners=[0], quota=128, ring_log2=7)
        bench.check_counters = True
        for address in (fmt.REG_ERR_INFO, fmt.REG_ERR_COUNT, fmt.REG_IRQ_STATUS, fmt.REG_SWEEP_STATUS):
            value = await bench.read_ok(address)
            bench.check(value == 0, f"register {address:#06x} reads {value:#x} after reset")
        await start_many(bench, 80, 0, 400, spread=400)
        await bench.expire_all()
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Ring write errors
# ----------------------------------------------------------------------------

@pyuvm.test()
class RingWriteErrors(UtmTest):
    """An event write error and a producer-index write error, then flush and reuse."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1, 2], quota=16, ring_log2=5, prescale=8)
        ring = RING_REGION + 1 * RING_SPAN
        bench.memory.inject("write", SLVERR, ring, ring + RING_SPAN)
        prod = PROD_REGION + 2 * 64
        bench.memory.inject("write", DECERR, prod, prod + 64)
        for owner in (0, 1, 2):
            await start_many(bench, 8, owner, 20, spread=100)
        await bench.drain()
        start = bench.cycle
        while any(bench.model.owners[owner].failed_at is None for owner in (1, 2)):
            bench.check(bench.cycle - start < 20_000,
                        f"owners {[owner for owner in (1, 2) if bench.model.owners[owner].failed_at is None]}"
                        f" saw no ring write error")
            await bench.cycles(64)
        await bench.cycles(16)
        for owner in (1, 2):
            await bench.confirm_disabled(owner)
            await bench.expect(0, fmt.START, fmt.BAD_OWNER, owner, 0, 5)
        await start_many(bench, 8, 0, 20, spread=100)
        await bench.quiesce()
        for owner in (1, 2):
            status = await bench.owner_read(owner, fmt.OWN_RING_STATUS)
            bench.check(status & 1, f"owner {owner}: RING_STATUS {status:#x}")

        # a flush empties the failed owner, and a new ring can then be set
        await bench.sweep(0x100 | 1)
        await bench.wait_sweep()
        await bench.consume_all()
        await bench.setup_owner(1, quota=16, ring_log2=5)
        await start_many(bench, 8, 1, 20, spread=50)
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Owner flush and rebuild
# ----------------------------------------------------------------------------

def flush_value(owner):
    return 0x100 | owner


async def disable(bench, owner):
    mask = bench.model.owners[owner].port_mask
    await bench.owner_write(owner, fmt.OWN_CTRL, mask << 8, expect=True)


@pyuvm.test()
class FlushUnderTraffic(UtmTest):
    """Flush one owner while the others run traffic with expiries."""

    watchdog_cycles = 600_000

    async def body(self, bench):
        owners = list(range(min(len(bench.dut.irq_event), 8)))
        await errors_on(bench, owners=owners, quota=32, ring_log2=6, prescale=4)
        victim = owners[len(owners) // 2]
        mix = Mix(durations=(100, 3000), short=0.1, stale=0.05)
        await Traffic(bench, mix, owners=owners).run(size(300, 1500))
        await bench.drain()
        others = [owner for owner in owners if owner != victim]
        await disable(bench, victim)
        background = cocotb.start_soon(Traffic(bench, mix, owners=others).run(size(400, 3000)))
        await bench.cycles(100)
        after = []
        done = False
        bench.event_listeners.append(
            lambda owner, event, cycle: after.append(event) if owner == victim and done else None)
        bench.check(await bench.sweep(flush_value(victim)), "flush refused")
        await bench.wait_sweep()
        done = True
        await background
        await bench.drain()
        await bench.quiesce()
        bench.check(not after, f"{len(after)} events of the flushed owner after the flush")
        for name, offset in (("COUNT", fmt.OWN_COUNT), ("PROD_INDEX", fmt.OWN_PROD_INDEX),
                             ("CONS_INDEX", fmt.OWN_CONS_INDEX)):
            value = await bench.owner_read(victim, offset)
            bench.check(value == 0, f"{name} {value} after the flush")


@pyuvm.test()
class FlushExpiryRace(UtmTest):
    """A flush meets the expiry of the owner's timers."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1], quota=32, prescale=1)
        await start_many(bench, 8, 0, 3000, spread=3000)
        now = bench.time.now_range(bench.cycle)[1]
        for offset in range(0, 24 * 40, 40):
            bench.send(offset // 40 % bench.geo.ports, fmt.START, 1, 0, 600 + offset, offset & 0xFFF)
        await bench.drain()
        await disable(bench, 1)
        start = bench.cycle
        while bench.cycle < start + 400:
            await RisingEdge(bench.dut.clk)
        await bench.sweep(flush_value(1))
        await bench.wait_sweep()
        fired = sum(1 for timer in bench.model.timers.values()
                    if timer.owner == 1 and timer.state == "fired")
        flushed = sum(1 for timer in bench.model.timers.values()
                      if timer.owner == 1 and timer.state == "flushed")
        bench.log.info("owner 1 from now %d: %d fired, %d flushed", now, fired, flushed)
        await bench.quiesce()


@pyuvm.test()
class FlushReenable(UtmTest):
    """Flush, then a new ring and enable at once, then traffic on the owner."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1], quota=32, prescale=4)
        await start_many(bench, 30, 1, 400, spread=2000)
        await bench.cycles(1000)
        await disable(bench, 1)
        await bench.sweep(flush_value(1))
        await bench.wait_sweep()
        ring = RING_REGION + 1 * RING_SPAN + 0x8000
        await bench.owner_write(1, fmt.OWN_RING_BASE_LO, ring & 0xFFFFFFFF, expect=True)
        await bench.owner_write(1, fmt.OWN_RING_SIZE, 6, expect=True)
        await bench.owner_write(1, fmt.OWN_CTRL, 0xFF01, expect=True)
        await start_many(bench, 20, 1, 100, spread=300)
        await bench.expire_all()
        await bench.quiesce()


@pyuvm.test()
class RebuildUnderTraffic(UtmTest):
    """A rebuild walk under traffic, then a quiescence check."""

    watchdog_cycles = 500_000

    async def body(self, bench):
        await errors_on(bench, owners=list(range(4)), quota=32, prescale=4)
        mix = Mix(durations=(100, 3000), short=0.1)
        await Traffic(bench, mix, owners=list(range(4))).run(size(200, 1000))
        await bench.drain()
        background = cocotb.start_soon(Traffic(bench, mix, owners=list(range(4))).run(size(400, 3000)))
        await bench.cycles(50)
        bench.check(await bench.sweep(0x200), "rebuild refused")
        await bench.wait_sweep()
        await background
        await bench.drain()
        await bench.quiesce()


@pyuvm.test()
class SweepRefusals(UtmTest):
    """SWEEP_CTRL refusals: enabled owner, bad bits, busy; its readback."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1], quota=64, prescale=1 << 10)
        geo = bench.geo
        for value in (flush_value(0), 0x300, 0x000, 0x001):
            await bench.sweep(value)
        if geo.owners < 64:
            await bench.sweep(0x200 | geo.owners)
        readback = await bench.read_ok(fmt.REG_SWEEP_CTRL)
        bench.check(readback == 0, f"SWEEP_CTRL reads {readback:#x} with no accepted write")
        await start_many(bench, 64, 1, LONG, spread=100_000)
        await disable(bench, 1)
        bench.check(await bench.sweep(flush_value(1)), "flush of a disabled owner refused")
        second = await bench.write(fmt.REG_SWEEP_CTRL, 0x200)
        status = await bench.read_ok(fmt.REG_SWEEP_STATUS)
        if status & 1:
            bench.check(second == SLVERR, f"second SWEEP_CTRL while busy answered {second}")
        bench.log.info("second write answered %d, busy %d after it", second, status & 1)
        await bench.wait_sweep()
        if second == OKAY:
            bench.model.sweep_started(0x200, bench.cycle)
            await bench.wait_sweep()
        readback = await bench.read_ok(fmt.REG_SWEEP_CTRL)
        expected = 0x200 if second == OKAY else flush_value(1)
        bench.check(readback == expected, f"SWEEP_CTRL reads {readback:#x}, expected {expected:#x}")
        await bench.quiesce()


@pyuvm.test()
class ResetMidWalk(UtmTest):
    """Reset in the middle of a flush walk, then a clean bring-up."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1], quota=256, ring_log2=8, prescale=1 << 10)
        await start_many(bench, 200, 1, LONG, spread=100_000)
        await disable(bench, 1)
        await bench.sweep(flush_value(1))

        # Reset as soon as the walk is seen busy, because a walk over the few
        # blocks of a large-D build ends within a few hundred cycles.
        status = await bench.read_ok(fmt.REG_SWEEP_STATUS)
        bench.check(status & 1, f"SWEEP_STATUS {status:#x} right after the flush was started")
        bench.dut.rst_n.value = 0
        bench.streams.flush()
        bench.model = None
        await bench.cycles(5)
        await SimTimer(3, unit="ns")
        await bench.bring_up(prescale=8, owners=[0, 1], quota=32, ring_log2=6)
        bench.check_counters = True
        status = await bench.read_ok(fmt.REG_SWEEP_STATUS)
        bench.check(status == 0, f"SWEEP_STATUS {status:#x} after reset")
        await start_many(bench, 40, 1, 200, spread=400)
        await bench.expire_all()
        await bench.quiesce()


@pyuvm.test()
class FlushFenced(UtmTest):
    """A flush passes over a fenced block and reports the owner's timers in it."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 2], quota=64, ring_log2=7)
        await start_many(bench, 40, 0, LONG, spread=50_000)
        await start_many(bench, 40, 2, LONG, spread=50_000)
        blocks = timers_by_block(bench)
        block = max(blocks, key=lambda item: sum(1 for timer in blocks[item] if timer.owner == 2))
        await fence_block(bench, block)
        kept = sum(1 for timer in frozen_in(bench, block) if timer.owner == 2)
        bench.log.info("block %d fenced with %d timers of owner 2", block, kept)
        await disable(bench, 2)
        await bench.sweep(flush_value(2))
        await bench.wait_sweep()
        count = await bench.owner_read(2, fmt.OWN_COUNT)
        bench.check(count == kept, f"COUNT {count} after the flush, {kept} timers in the fenced block")
        await bench.quiesce()
        await bench.fence_clear(block)
        await settle_lost(bench)
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Ordering corners
# ----------------------------------------------------------------------------

@pyuvm.test()
class CrossPortHandles(UtmTest):
    """Commands on one handle from several ports, judged by any serial order."""

    watchdog_cycles = 600_000

    async def body(self, bench):
        await bench.bring_up(prescale=4, owners=[0, 1], quota=128, ring_log2=7)
        bench.check_counters = True
        bench.model.linearize = True
        geo = bench.geo
        await start_many(bench, 64, 0, 20_000, spread=5000)
        await start_many(bench, 32, 1, 20_000, spread=5000)
        for _ in range(size(25, 150)):
            now = bench.time.now_range(bench.cycle)[1]
            targets = [timer for timer in bench.model.live.values()
                       if fmt.serial_diff(timer.dl_lo, now) > 1000]
            bench.random.shuffle(targets)
            for timer in targets[:6]:
                ports = bench.random.sample(range(geo.ports), min(geo.ports, bench.random.randint(2, 4)))
                for port in ports:
                    owner = timer.owner if bench.random.random() < 0.9 else timer.owner ^ 1
                    if bench.random.random() < 0.25:
                        bench.send(port, fmt.STOP, owner, timer.handle)
                    else:
                        bench.send(port, fmt.RESTART, owner, timer.handle,
                                   2000 + bench.random.randrange(20_000))
            for _ in range(bench.random.randrange(4)):
                bench.send(bench.random.randrange(geo.ports), fmt.START, bench.random.randrange(2),
                           0, 3000 + bench.random.randrange(20_000))
            await bench.drain()
        await bench.quiesce()
        groups = bench.model.stats.get("groups", 0)
        bench.log.info("cross-port groups %d, reordered %d", groups, bench.model.stats.get("reordered", 0))
        bench.check(groups >= 20, f"only {groups} handles had commands from several ports in flight")


@pyuvm.test()
class ProducerBound(UtmTest):
    """Every event is covered by a producer-index writeback within 1,024 + 2L cycles."""

    watchdog_cycles = 500_000

    async def body(self, bench):
        await bench.bring_up(prescale=4, owners=list(range(8)), quota=48, ring_log2=6)
        bench.check_counters = True
        bench.model.prod_bound = True
        for owner in range(0, 8, 2):
            await bench.owner_write(owner, fmt.OWN_MODERATION, 16 | 2000 << 16, expect=True)
        traffic = Traffic(bench, Mix(start=0.5, stop=0.15, restart=0.35, durations=(20, 600),
                                     short=0.3), owners=list(range(8)))
        await traffic.run(size(350, 4000))
        await bench.drain()
        await bench.expire_all()
        await bench.quiesce()
        bench.log.info("events %d, largest lateness %d", bench.model.stats["events"],
                       bench.model.stats["late_max"])


@pyuvm.test()
class NowWriteInFlight(UtmTest):
    """NOW refused while a command is inside the block, accepted after every response."""

    async def body(self, bench):
        await bench.bring_up(prescale=8, owners=[0], quota=64, ring_log2=6)
        bench.check_counters = True
        geo = bench.geo
        for attempt in range(4):
            # stale handles on blocks never read, so every command misses
            base = (attempt * 97 + 11) % geo.blocks
            for port in range(geo.ports):
                for index in range(3):
                    block = (base + port * 3 + index) % geo.blocks
                    bench.send(port, fmt.STOP, 0, fmt.handle_of(block * geo.d, 5))
            while bench.streams.queued():
                await RisingEdge(bench.dut.clk)
            await bench.cycles(attempt)
            await bench.write_ok(fmt.REG_CTRL, 0)
            accepted = await bench.write_now(0x1000 * (attempt + 1))
            bench.check(not accepted or not bench.model.pending_count(),
                        "NOW accepted with commands in flight")
            await bench.drain()
            await bench.cycles(600)
            bench.check(await bench.write_now(0x7FFF0000 + attempt), "NOW refused while idle")
            await bench.write_ok(fmt.REG_CTRL, 1)
        await start_many(bench, 20, 0, 30, spread=40)
        await bench.expire_all()
        await bench.quiesce()


# ----------------------------------------------------------------------------
# STARTs that certainly land in a fenced block
# ----------------------------------------------------------------------------

# Slots freed in the chosen block of a full heap, one per owner
FREED = 6

# Offsets from the fill error response at which a fence clear and STARTs are
# written in FenceClearRace, in cycles. UTM_RACE_OFFSETS picks some of them,
# so that the rounds can run in several targets side by side.
RACE_OFFSETS = (1, 2, 3, 4, 6, 8, 0, -2, -6)
if os.environ.get("UTM_RACE_OFFSETS"):
    RACE_OFFSETS = tuple(int(text) for text in os.environ["UTM_RACE_OFFSETS"].split(","))

# CI keeps one offset of each outcome, so that each target still has a clear
# on both sides of the fence. The clear at -6 is judged before the fence. At
# 0 it is judged after it while the block's reserved slots are still in the
# allocator, so the STARTs take them and end LOST. At +6 the allocator drops
# the slots while the STARTs arrive, and at +8 every START answers FULL.
RACE_OFFSETS_CI = (-6, 0, 6, 8)
RACE_OFFSETS = size(tuple(offset for offset in RACE_OFFSETS if offset in RACE_OFFSETS_CI),
                    RACE_OFFSETS)


# Memory latency while CI fills the heap, in cycles. The fill only sets the
# cases up, and at the bench's latency it takes most of their run time.
FILL_LATENCY = 4


async def fill_heap(bench):
    """Every slot live with a long deadline, time held."""
    memory = bench.memory
    latencies = memory.read_latency, memory.write_latency
    memory.read_latency = size(FILL_LATENCY, memory.read_latency)
    memory.write_latency = size(FILL_LATENCY, memory.write_latency)
    await fill_to(bench, bench.geo.slots, LONG)
    await bench.quiesce(consume=False)
    memory.read_latency, memory.write_latency = latencies


def fresh_block(bench, used):
    """A block full of live timers, not used before and not read lately."""
    blocks = timers_by_block(bench)
    recent = set(sorted(bench.leaf_reads, key=bench.leaf_reads.get)[-4 * bench.geo.cache_blocks:])
    choices = [block for block, timers in blocks.items()
               if len(timers) == bench.geo.d and block not in used and block not in recent]
    return bench.random.choice(sorted(choices))


async def free_slots(bench, block, count):
    """STOP count timers of the block, so that its slots are the only free
    ones of the heap and the allocator can hand out no other. Returns the
    owners, each of which has one quota unit to spend."""
    stopped = timers_by_block(bench)[block][:count]
    for index, timer in enumerate(stopped):
        bench.send(index % bench.geo.ports, fmt.STOP, timer.owner, timer.handle)
    await bench.drain()
    for timer in stopped:
        bench.check(bench.model.timers[timer.handle].state == "stopped",
                    f"STOP of {timer.handle:#010x} in block {block} did not succeed")
    return [timer.owner for timer in stopped]


async def evicted(bench, block):
    """Write the block back and make sure nothing has read it since."""
    for _ in range(4):
        await evict(bench, block)
        if bench.leaf_reads.get(block, 0) < bench.leaf_writes[block]:
            return
    bench.fail(f"block {block} kept coming back into the cache")


def in_block(bench, handle, block):
    return fmt.handle_slot(handle) // bench.geo.d == block


async def wait_ended(bench, handles, limit=30_000):
    start = bench.cycle
    while any(bench.model.timers[handle].state == "live" for handle in handles):
        bench.check(bench.cycle - start < limit,
                    f"timers {[hex(h) for h in handles if bench.model.timers[h].state == 'live']} "
                    f"did not end within {limit} cycles")
        await bench.cycles(64)
        await bench.consume_all()


@pyuvm.test()
class StartInFencedBlock(UtmTest):
    """With every free slot of the heap in one block, a START must take a
    slot there. Its leaf write meets a fill error, so it must end as a LOST
    event. After the fence clear the heap is filled again, which hands out
    the START's slot once more, with the generation after the LOST one."""

    watchdog_cycles = 2_000_000

    async def body(self, bench):
        await errors_on(bench, quota=64, ring_log2=6, prescale=0)
        await fill_heap(bench)
        block = fresh_block(bench, set())
        owners = await free_slots(bench, block, 2)
        await bench.quiesce(consume=False)
        await evicted(bench, block)
        bench.inject_block("read", block)
        rsp = await bench.expect(0, fmt.START, fmt.OK, owners[0], 0, LONG, 0x3A5)
        bench.check(in_block(bench, rsp.handle, block),
                    f"START took slot {fmt.handle_slot(rsp.handle):#x}, outside block {block}, "
                    f"the only one with free slots")
        await wait_ended(bench, [rsp.handle])
        state = bench.model.timers[rsp.handle].state
        bench.check(state == "lost", f"START {rsp.handle:#010x} in fenced block ended {state}")
        bench.check(bench.model.fence(block) is not None, f"block {block} not fenced")
        await bench.quiesce()
        await bench.fence_clear(block)
        await settle_lost(bench)
        await bench.quiesce()
        await fill_heap(bench)


@pyuvm.test()
class StartBehindClear(UtmTest):
    """With every free slot of the heap in one block, a fence clear is
    answered while the block is open, a writeback error fences the block
    after it, and every START behind the clear must take a slot of the
    block and end as a LOST event."""

    watchdog_cycles = 2_000_000

    async def body(self, bench):
        await errors_on(bench, quota=64, ring_log2=6, prescale=0)
        await fill_heap(bench)
        geo = bench.geo

        block = fresh_block(bench, set())
        owners = await free_slots(bench, block, 4)
        await bench.quiesce(consume=False)
        old, stopped, stop, answered = await clear_behind_failing_writeback(bench, block)
        cookies = [(port % geo.ports, bench.send(port % geo.ports, fmt.START, owner, 0, LONG,
                                                 port).cookie)
                   for port, owner in enumerate(owners)]
        await bench.drain()
        handles = []
        for port, cookie in cookies:
            reply = bench.answers[(port, cookie)][0]
            bench.check(reply.status == fmt.OK and in_block(bench, reply.handle, block),
                        f"START behind the clear answered {fmt.STATUS_NAMES.get(reply.status)} "
                        f"with slot {fmt.handle_slot(reply.handle):#x}, block {block} expected")
            handles.append(reply.handle)
        while bench.model.fence(block) is None:
            bench.check(bench.cycle - answered < 20_000, f"block {block} never fenced")
            await bench.cycles(64)
        bench.check(bench.leaf_writes[block] > answered,
                    f"block {block} fenced before the clear was answered")
        await bench.drain()
        status = bench.answers[(1 % geo.ports, stop.cookie)][0].status
        bench.check(status == fmt.FENCED,
                    f"STOP behind the failed writeback answered {fmt.STATUS_NAMES.get(status)}")
        await settle_lost(bench)
        await wait_ended(bench, handles)
        ended = {hex(handle): bench.model.timers[handle].state for handle in old + handles
                 if handle != stopped.handle}
        bench.check(all(state == "lost" for state in ended.values()),
                    f"timers of block {block} and STARTs behind the clear ended {ended}")
        bench.log.info("%d STARTs behind the clear of block %d, all LOST", len(handles), block)
        await bench.quiesce()
        bench.zero_block(block)
        bench.check(await bench.fence_clear(block), f"block {block} not fenced in the model")
        await settle_lost(bench)
        await bench.quiesce()


@pyuvm.test()
class ClearAheadOfWritebackError(UtmTest):
    """Case 6.5 of the protocol models (PM-10). The one free slot of the
    heap lies in a dirty block, whose writeback is held and then answered
    SLVERR. A STOP of the block waits for the writeback, and a fence clear
    is answered while the block is still open, ahead of a START that takes
    the free slot. The clear must read nothing and leave the fence in
    place, the STOP answers FENCED and the START ends as one LOST event.
    After software zeroes the block, a second clear unfences it with no
    further LOST event, and a START then takes and frees its slot again."""

    watchdog_cycles = 2_000_000

    async def body(self, bench):
        await errors_on(bench, quota=64, ring_log2=6, prescale=0)
        await fill_heap(bench)
        geo = bench.geo
        block = fresh_block(bench, set())
        owners = await free_slots(bench, block, 1)
        await bench.quiesce(consume=False)

        old, stopped, stop, answered = await clear_behind_failing_writeback(bench, block)
        bench.check(bench.model.fence(block) is None,
                    f"block {block} fenced before the clear was answered; the case is void")
        start = await bench.call(0, fmt.START, owners[0], 0, LONG, 0x65)
        bench.check(start.status == fmt.OK and in_block(bench, start.handle, block),
                    f"START behind the clear answered {fmt.STATUS_NAMES.get(start.status)} with "
                    f"slot {fmt.handle_slot(start.handle):#x}, block {block} expected")

        # the writeback fails after the clear was judged
        while bench.model.fence(block) is None:
            bench.check(bench.cycle - answered < 20_000, f"block {block} never fenced")
            await bench.cycles(64)
        fenced_at = bench.model.fence(block).start
        bench.log.info("block %d: clear answered at cycle %d, fenced at %d", block, answered,
                       fenced_at)
        await bench.drain()
        status = bench.answers[(1 % geo.ports, stop.cookie)][0].status
        bench.check(status == fmt.FENCED,
                    f"STOP behind the failed writeback answered {fmt.STATUS_NAMES.get(status)}")
        await settle_lost(bench)
        await wait_ended(bench, [start.handle])
        ended = {hex(handle): bench.model.timers[handle].state
                 for handle in old + [start.handle] if handle != stopped.handle}
        bench.check(all(state == "lost" for state in ended.values()),
                    f"timers of block {block} and the START behind the clear ended {ended}")

        # the early clear read nothing and left the fence
        await bench.cycles(1000)
        bench.check(bench.leaf_reads.get(block, -1) < fenced_at,
                    f"block {block} read at cycle {bench.leaf_reads.get(block)}, fenced at "
                    f"{fenced_at} with no clear since")
        await bench.expect(0, fmt.STOP, fmt.FENCED, stopped.owner, stopped.handle)
        await bench.expect(0, fmt.RESTART, fmt.FENCED, owners[0], start.handle, LONG)
        await bench.quiesce()

        # zeroed, then cleared: no LOST event, and the block takes timers again
        lost = []
        bench.event_listeners.append(
            lambda owner, event, cycle: lost.append(event.handle)
            if event.status == fmt.LOST and in_block(bench, event.handle, block) else None)
        bench.zero_block(block)
        bench.check(await bench.fence_clear(block), f"block {block} not fenced in the model")
        await settle_lost(bench)
        await bench.quiesce()
        bench.check(not lost, f"LOST events {[hex(h) for h in lost]} after the block was zeroed")
        await bench.expect(0, fmt.STOP, fmt.STALE, stopped.owner, stopped.handle)
        again = await bench.call(0, fmt.START, owners[0], 0, LONG, 0x66)
        bench.check(again.status == fmt.OK and in_block(bench, again.handle, block),
                    f"START after the clear answered {fmt.STATUS_NAMES.get(again.status)} with "
                    f"slot {fmt.handle_slot(again.handle):#x}, block {block} expected")
        await bench.expect(0, fmt.STOP, fmt.OK, owners[0], again.handle)
        await bench.quiesce()

async def racing_clear(bench, block, result):
    """FENCE_CLEAR written while a fill error of the block may land before
    the clear enters the window."""
    issued = bench.cycle
    bench.model.fence_clear_racing(block, issued)
    resp = await bench.write(fmt.REG_FENCE_CLEAR, block)
    bench.check(resp == OKAY, f"FENCE_CLEAR of block {block} answered {resp}")
    bench.model.fence_clear_entered(block, bench.cycle)
    result.extend((issued, bench.cycle))


async def clear_behind_failing_writeback(bench, block):
    """Dirties the block and evicts it with its writeback answered SLVERR
    6,000 cycles late, then sends a STOP of one of its timers, which waits on
    the writeback, and writes FENCE_CLEAR of the still open block behind it.
    Returns the block's handles, the stopped timer, the STOP and the cycle
    at which the clear was answered."""
    geo = bench.geo
    address = bench.block_address(block)
    rule = bench.memory.inject("write", SLVERR, address, address + geo.block_bytes,
                               delay=6000)
    old = [timer.handle for timer in timers_by_block(bench)[block]]
    victim = timers_by_block(bench)[block][0]
    await bench.expect(0, fmt.RESTART, fmt.OK, victim.owner, victim.handle, LONG)
    for _ in range(12):
        if any(burst.addr == address for burst in bench.memory.open_writes):
            break
        blocks = timers_by_block(bench)
        others = [other for other in blocks if other != block]
        bench.random.shuffle(others)
        for index, other in enumerate(others[:3 * geo.cache_blocks]):
            timer = blocks[other][0]
            bench.send(index % geo.ports, fmt.RESTART, timer.owner, timer.handle,
                       LONG + bench.random.randrange(1000))
        await bench.drain()
    bench.check(rule.hits, f"the writeback of block {block} was not issued")
    stopped = timers_by_block(bench)[block][-1]
    stop = bench.send(1 % geo.ports, fmt.STOP, stopped.owner, stopped.handle)
    await bench.cycles(16)
    bench.check(not bench.model.fence_clear_issued(block, bench.cycle),
                f"block {block} fenced in the model before its write response")
    resp = await bench.write(fmt.REG_FENCE_CLEAR, block)
    bench.check(resp == OKAY, f"FENCE_CLEAR of open block {block} answered {resp}")
    answered = bench.cycle
    return old, stopped, stop, answered


async def race_clear_round(bench, block, owners, mark, offset, tag_base, clear_at):
    """One round of a fence clear racing a fill error. The first START's
    leaf write reads the block and gets the error. The other STARTs follow
    from offset cycles before the error response, one a cycle over the
    other ports, and the clear is written beside the one at index clear_at.
    Returns the first START, the other STARTs' ports and cookies, the
    clear's issue and answer cycles, and the cycle of the fence."""
    first = bench.send(0, fmt.START, owners[0], 0, LONG, tag_base | offset & 0xFF)
    while bench.leaf_reads.get(block, 0) <= mark:
        await RisingEdge(bench.dut.clk)
    error_at = bench.leaf_reads[block] + bench.read_latency
    while bench.cycle < error_at + offset - 2:
        await RisingEdge(bench.dut.clk)
    cookies = []
    result = []
    clear = None
    for index, owner in enumerate(owners[1:]):
        if index == clear_at:
            clear = cocotb.start_soon(racing_clear(bench, block, result))
        port = 1 + index % (bench.geo.ports - 1)
        cookies.append((port, bench.send(port, fmt.START, owner, 0, LONG, index).cookie))
        await RisingEdge(bench.dut.clk)
    await clear
    await bench.drain()
    while bench.cycle < error_at + 64:
        await RisingEdge(bench.dut.clk)
    last = bench.model._last_fence(block)
    bench.check(last is not None and last.start >= error_at - 8,
                f"the read of block {block} at cycle {error_at - bench.read_latency} "
                f"fenced nothing")
    return first, cookies, result, last.start


@pyuvm.test()
class FenceClearRace(UtmTest):
    """A fill error fences a block whose slots are all that the allocator
    holds, while a fence clear of the block and STARTs are written in the
    cycles around the error response (R25 of the design review). Each round
    shifts the writes by a few cycles, so that the clear enters the window
    before the fence, just after it while the block's reserved slots are
    still in the allocator, and later. Every outcome is judged by the fence
    rules of the model.

    Each round hands out the slots of its LOST STARTs again when it fills
    the heap, which StartInFencedBlock checks on its own. The model records
    its disagreements here instead of stopping at the first, so that every
    round runs, and the test fails at its end if any was recorded."""

    watchdog_cycles = 4_000_000

    async def body(self, bench):
        await errors_on(bench, quota=64, ring_log2=6, prescale=0)
        bench.model.strict = False
        await fill_heap(bench)
        used = set()
        judged = {"before": 0, "after": 0}
        lost_starts = 0
        for offset in RACE_OFFSETS:
            block = fresh_block(bench, used)
            used.add(block)
            owners = await free_slots(bench, block, FREED)
            await bench.quiesce(consume=False)
            await evicted(bench, block)
            mark = bench.leaf_reads.get(block, 0)
            bench.inject_block("read", block)
            reads = []
            chained = bench.memory.on_read

            def note(burst, block=block, reads=reads, chained=chained):
                chained(burst)
                if burst.addr == bench.block_address(block):
                    reads.append(burst.cycle)

            bench.memory.on_read = note

            first, cookies, result, fenced_at = await race_clear_round(
                bench, block, owners, mark, offset, 0x100, clear_at=2)
            fence = bench.model.fence(block)
            await bench.cycles(1500)
            if fence is not None and fence.end is None and fence.issued is not None \
                    and bench.leaf_reads[block] <= fenced_at:
                if result[0] >= fenced_at:
                    # The clear's write began after the error response, so it
                    # entered the window after the fence took effect.
                    bench.model.fail(f"FENCE_CLEAR of block {block} issued at cycle {result[0]}, "
                                     f"not before its fill error at {fenced_at}, and answered at "
                                     f"{result[1]}, never read the block, so the fence stayed")
                fence.racing = True
                bench.model.racing_clear_unused(block)
            cleared = bench.model.fence(block) is None or bench.model.fence(block).issued is not None
            judged["after" if cleared and fenced_at <= result[1] else "before"] += 1
            statuses = []
            handles = [bench.answers[(0, first.cookie)][0].handle]
            for port, cookie in cookies:
                reply = bench.answers[(port, cookie)][0]
                statuses.append(fmt.STATUS_NAMES.get(reply.status, reply.status))
                if reply.status == fmt.OK:
                    handles.append(reply.handle)
            bench.log.info("offset %+d: error at cycle %d, clear issued %d and answered %d, "
                           "judged %s the fence, reads of the block at %s; STARTs %s",
                           offset, fenced_at, result[0], result[1],
                           "after" if cleared else "before", reads, statuses)
            await settle_lost(bench)
            if bench.model.fence(block) is not None:
                await bench.fence_clear(block)
                await settle_lost(bench)
            await bench.quiesce()
            bench.memory.on_read = chained
            ends = [bench.model.timers[handle].state for handle in handles]
            lost_starts += ends.count("lost")
            bench.log.info("offset %+d: STARTs ended %s", offset, ends)
            await fill_heap(bench)
        bench.log.info("clears judged before the fence %d, after it %d; %d STARTs ended LOST",
                       judged["before"], judged["after"], lost_starts)
        kinds = {}
        for message in bench.model.errors:
            kind = ("generation" if "generation" in message
                    else "clear after the error left the fence" if "fence stayed" in message
                    else "other")
            kinds[kind] = kinds.get(kind, 0) + 1
        bench.log.info("model disagreements by kind: %s", kinds)
        bench.check(judged["before"] and judged["after"],
                    f"the offsets did not straddle the fence: {judged}")


@pyuvm.test()
class LostStartWriteError(UtmTest):
    """A START takes a slot of a block whose fill then fails, so it is
    delivered as a LOST event, and the write of its entry that keeps the
    LOST generation in the slot fails too. Software follows the rule for a
    failed write: it zeroes the block before the fence clear. The heap is
    then filled again, and the model checks that every handle handed out
    names no live timer and carries the generation that follows the zeroed
    block."""

    watchdog_cycles = 2_000_000

    async def body(self, bench):
        await errors_on(bench, quota=64, ring_log2=6, prescale=0)
        await fill_heap(bench)
        geo = bench.geo
        block = fresh_block(bench, set())
        owners = await free_slots(bench, block, geo.d)
        await bench.quiesce(consume=False)

        # the STOPs left the block dirty, so other blocks push it out
        before = bench.cycle
        for _ in range(12):
            blocks = timers_by_block(bench)
            others = sorted(other for other in blocks if other != block)
            bench.random.shuffle(others)
            for index, other in enumerate(others[:3 * geo.cache_blocks]):
                timer = blocks[other][0]
                bench.send(index % geo.ports, fmt.RESTART, timer.owner, timer.handle,
                           LONG + bench.random.randrange(1000))
            await bench.drain()
            await bench.cycles(2 * bench.write_latency + 64)
            if bench.leaf_writes.get(block, 0) > before \
                    and bench.leaf_reads.get(block, 0) < bench.leaf_writes[block]:
                break
        bench.check(bench.leaf_writes.get(block, 0) > before
                    and bench.leaf_reads.get(block, 0) < bench.leaf_writes[block],
                    f"block {block} was not written back and left alone")
        writes = bench.leaf_writes.get(block, 0)
        bench.inject_block("read", block)
        rule = bench.inject_block("write", block)
        rsp = await bench.expect(0, fmt.START, fmt.OK, owners[0], 0, LONG, 0x3A6)
        bench.check(in_block(bench, rsp.handle, block),
                    f"START took slot {fmt.handle_slot(rsp.handle):#x}, outside block {block}, "
                    f"the only one with free slots")
        await wait_ended(bench, [rsp.handle])
        state = bench.model.timers[rsp.handle].state
        bench.check(state == "lost", f"START {rsp.handle:#010x} in fenced block ended {state}")
        await bench.quiesce()
        bench.check(len(rule.hits) == 1 and bench.leaf_writes.get(block, 0) > writes,
                    f"the LOST START's write of block {block} did not meet its error "
                    f"({len(rule.hits)} hits)")
        bench.check(bench.model.fence(block) is not None, f"block {block} not fenced")
        bench.zero_block(block)
        bench.check(await bench.fence_clear(block), f"block {block} not fenced in the model")
        await settle_lost(bench)
        await bench.quiesce()
        await fill_heap(bench)
        reused = [timer for timer in bench.model.live.values()
                  if timer.slot // geo.d == block]
        bench.check(len(reused) == geo.d, f"{len(reused)} timers in the cleared block after "
                                          f"the heap was filled, {geo.d} expected")
        bench.check(all(timer.handle != rsp.handle for timer in reused),
                    f"the LOST handle {rsp.handle:#010x} was handed out again")


# Offsets from the fill error response, in cycles, at which ClearHarvestStart
# writes its fence clear and STARTs, one round each. CI keeps the first, the
# one at the error and the last.
HARVEST_RACE_OFFSETS = size((-1, 0, 3), (-1, 0, 1, 2, 3))


class ClearRaceWatch:
    """Follows the window and the allocator around a fence clear of one block:
    the cycle the clear enters, the allocator's HARVEST request of the block
    placed in the next cycle, HARVEST requests and STARTs that meet the
    clear in the window, and the fence notice."""

    def __init__(self, bench, block):
        self.bench = bench
        self.block = block
        self.entered = None
        self.notice = None
        self.placed = None
        self.harvest_held = 0
        self.harvest_behind = 0
        self.start_held = 0
        self.take_behind = 0
        self.done = False

    def slot_block(self, slot):
        return slot >> self.bench.geo.d_bits

    @staticmethod
    def top_field(signal, width):
        """The most significant width bits of a packed struct."""
        return int(signal.value) >> (len(signal) - width)

    async def run(self):
        bench = self.bench
        order = bench.dut.u_order
        alloc = bench.dut.u_alloc
        fence_held = len(order.valid_q) - 1
        block_bits = bench.geo.slot_bits - bench.geo.d_bits
        block_mask = (1 << block_bits) - 1
        place = 0
        while not self.done:
            await RisingEdge(bench.dut.clk)
            await ReadOnly()
            held_block = (int(order.block_q.value) >> (fence_held * block_bits)) & block_mask
            clear_in = (int(order.valid_q.value) >> fence_held) & 1 and held_block == self.block
            if self.entered is None and int(order.csr_order_fence_valid.value) \
                    and int(order.order_csr_fence_ready.value) \
                    and int(order.csr_order_fence.value) == self.block:
                # the handshake is sampled at the next edge, so the request is
                # placed a cycle later to reach the window behind the clear
                self.entered = bench.cycle + 1
                place = 2
            if int(alloc.lcache_alloc_fence_valid.value) and self.notice is None:
                notice = self.top_field(alloc.lcache_alloc_fence, block_bits + 1)
                if notice == (self.block << 1 | 1):
                    self.notice = bench.cycle
            await FallingEdge(bench.dut.clk)
            if place == 1:
                # The allocator asks for a HARVEST of the block, as a descent
                # would that read its count before the fence notice. It is
                # placed only while the allocator asks for nothing else.
                if not int(alloc.req_valid_q.value) and not int(alloc.descent_busy_q.value):
                    alloc.req_block_q.value = self.block
                    alloc.req_handover_q.value = 0
                    alloc.req_from_line_q.value = 0
                    alloc.req_valid_q.value = 1
                    self.placed = bench.cycle
            place -= int(place > 0)

            # handshakes as the next edge samples them
            await ReadOnly()
            if clear_in and self.notice is None:
                request = int(order.alloc_order_harvest_valid.value)
                harvest = int(order.alloc_order_harvest.value)
                if request and harvest == self.block:
                    if int(order.order_alloc_harvest_ready.value):
                        self.harvest_behind += 1
                    else:
                        self.harvest_held += 1
                head = self.top_field(order.alloc_order_stash, bench.geo.slot_bits)
                offered = int(order.alloc_order_stash_valid.value) \
                    and self.slot_block(head) == self.block
                if offered and int(order.order_alloc_stash_take.value):
                    self.take_behind += 1
                elif offered and int(order.ingress_order_cmd_valid.value) \
                        and self.top_field(order.ingress_order_cmd, 8) == fmt.START:
                    self.start_held += 1

    def exact(self):
        """The clear entered, the HARVEST was asked for behind it and a START
        met a slot of the block, all before the fence notice."""
        return (self.placed is not None and self.harvest_held + self.harvest_behind > 0
                and self.start_held + self.take_behind > 0)


@pyuvm.test()
class ClearHarvestStart(UtmTest):
    """A fill error fences a block whose slots are all that the stash holds.
    Around the error response a fence clear of the block enters the window,
    the allocator asks for a HARVEST of the block in the next cycle and
    STARTs arrive while the stash still offers the block's slots, before the
    fence notice (R32 of the design review). The HARVEST must wait until the
    clear has left, so that it cannot reserve a slot that the clear frees
    while a START behind both still holds it. The model checks every handle
    handed out then and when the heap is filled again. The test fails unless some round placed the exact
    sequence."""

    watchdog_cycles = 4_000_000

    async def body(self, bench):
        await errors_on(bench, quota=64, ring_log2=6, prescale=0)
        bench.model.strict = False
        await fill_heap(bench)
        used = set()
        exact = 0
        for offset in HARVEST_RACE_OFFSETS:
            block = fresh_block(bench, used)
            used.add(block)
            owners = await free_slots(bench, block, FREED)
            await bench.quiesce(consume=False)
            await evicted(bench, block)
            mark = bench.leaf_reads.get(block, 0)
            bench.inject_block("read", block)
            watch = ClearRaceWatch(bench, block)
            watcher = cocotb.start_soon(watch.run())

            first, cookies, result, fenced_at = await race_clear_round(
                bench, block, owners, mark, offset, 0x200, clear_at=1)
            await bench.cycles(1500)
            fence = bench.model.fence(block)
            if fence is not None and fence.end is None and fence.issued is not None \
                    and bench.leaf_reads[block] <= fenced_at:
                fence.racing = True
                bench.model.racing_clear_unused(block)
            watch.done = True
            await watcher
            handles = [bench.answers[(0, first.cookie)][0].handle]
            statuses = []
            for port, cookie in cookies:
                reply = bench.answers[(port, cookie)][0]
                statuses.append(fmt.STATUS_NAMES.get(reply.status, reply.status))
                if reply.status == fmt.OK:
                    handles.append(reply.handle)
            bench.log.info("offset %+d: error at %d, clear entered %s, HARVEST placed %s, "
                           "notice %s; HARVEST held %d and taken %d cycles behind the clear, "
                           "STARTs offered a slot of the block %d cycles, slots taken behind "
                           "it %d; STARTs %s",
                           offset, fenced_at, watch.entered, watch.placed, watch.notice,
                           watch.harvest_held, watch.harvest_behind, watch.start_held,
                           watch.take_behind, statuses)
            bench.check(watch.harvest_behind == 0,
                        f"HARVEST of block {block} taken behind its fence clear")
            exact += int(watch.exact())
            await settle_lost(bench)
            if bench.model.fence(block) is not None:
                await bench.fence_clear(block)
                await settle_lost(bench)
            await bench.quiesce()
            bench.log.info("offset %+d: STARTs ended %s", offset,
                           [bench.model.timers[handle].state for handle in handles])
            await fill_heap(bench)
        bench.log.info("%d of %d rounds placed the clear, the HARVEST and a START before "
                       "the fence notice", exact, len(HARVEST_RACE_OFFSETS))
        bench.check(exact > 0, "no round placed the clear, the HARVEST and a START before "
                               "the fence notice")


# ----------------------------------------------------------------------------
# Reset with the expiry pipeline full
# ----------------------------------------------------------------------------

# Handshake outputs that must stay low while reset is asserted
RESET_QUIET = ("s_cmd_tready", "m_rsp_tvalid", "m_axi_awvalid", "m_axi_wvalid",
               "m_axi_arvalid", "m_axi_bready", "m_axi_rready", "s_axil_awready",
               "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid")


async def reset_in_traffic(bench, hold=8):
    """Assert reset with traffic in flight and offer a command on every port
    and a register read and write while it is held, none of which may be
    taken. In the first cycle after release, offer a register read, which
    must be answered, and a START on port 0, which must wait for ENABLE.
    Returns the START."""
    dut = bench.dut
    ports = len(dut.s_cmd_tvalid)
    dut.rst_n.value = 0
    bench.streams.flush()
    bench.model = None
    await FallingEdge(dut.clk)
    dut.s_cmd_tvalid.value = (1 << ports) - 1
    dut.s_axil_araddr.value = fmt.REG_NOW
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = fmt.REG_CTRL
    dut.s_axil_wdata.value = 1
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    for index in range(hold):
        await FallingEdge(dut.clk)
        if index < 1:
            continue
        high = [name for name in RESET_QUIET if set(str(getattr(dut, name).value)) != {"0"}]
        bench.check(not high, f"{', '.join(high)} not low in cycle {index + 1} of reset")

    # release with a register read and one command beat offered
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_cmd_tvalid.value = 0
    dut.s_axil_araddr.value = fmt.REG_ID
    await SimTimer(2, unit="ns")
    dut.rst_n.value = 1
    start = bench.send(0, fmt.START, 0, 0, 50, 0x7E1)
    first = bench.cycle
    while True:
        await RisingEdge(dut.clk)
        if int(dut.s_axil_arready.value):
            dut.s_axil_arvalid.value = 0
            break
        bench.check(bench.cycle - first < 32, "register read after reset never accepted")
    reply = await bench.axil.read_if.r_channel.recv()
    bench.check(int(reply.rdata) == fmt.ID_VALUE and int(reply.rresp) == 0,
                f"first read after reset returned {int(reply.rdata):#x}, response {int(reply.rresp)}")
    bench.check(not int(dut.s_cmd_tready.value), "command port ready before ENABLE")
    bench.check(bench.streams.queued(0) == 1, "START taken before ENABLE")
    return start


@pyuvm.test()
class ResetExpiryFull(UtmTest):
    """Reset while a crowd of deadlines in random blocks is being expired
    through a four-block cache, so that many EXPIREs wait on fills and
    prefetches are out, with back-to-back commands on one block beside
    them. Then transfers in the first cycle after reset, a clean bring-up,
    the old handles STALE, and traffic to quiescence."""

    watchdog_cycles = 1_500_000

    async def body(self, bench):
        for round_number in range(2):
            await errors_on(bench, quota=16, ring_log2=6, prescale=0)
            geo = bench.geo
            owners = list(range(geo.owners))
            count = min(geo.slots // 2, 16 * geo.owners)
            sent = 0
            while sent < count:
                for port in range(geo.ports):
                    if sent < count and bench.streams.queued(port) < 4:
                        bench.send(port, fmt.START, owners[sent % len(owners)], 0,
                                   40 + bench.random.randrange(40), sent & 0xFFF)
                        sent += 1
                await RisingEdge(bench.dut.clk)
            await bench.drain()
            await bench.quiesce(consume=False)

            # one block for back-to-back commands, with long deadlines
            blocks = timers_by_block(bench)
            block = max(blocks, key=lambda item: len(blocks[item]))
            hot = blocks[block]
            for timer in hot:
                await bench.expect(0, fmt.RESTART, fmt.OK, timer.owner, timer.handle, LONG)
            await bench.set_prescale(16)

            # wait for the crowd to be expiring on misses
            reads = bench.memory.counts["reads"]
            events = bench.model.stats["events"]
            start = bench.cycle
            index = 0
            while True:
                open_reads = bench.memory.reads_open
                late = bench.model.stats["events"] > events + 8 + 120 * round_number
                if open_reads >= 6 and late:
                    break
                bench.check(bench.cycle - start < 60_000, "expiry never had reads in flight")
                timer = hot[index % len(hot)]
                index += 1
                if bench.streams.queued(1 % geo.ports) < 2:
                    bench.send(1 % geo.ports, fmt.RESTART, timer.owner, timer.handle,
                               LONG + index)
                    bench.send(1 % geo.ports, fmt.RESTART, timer.owner, timer.handle,
                               LONG + index + 1)
                await RisingEdge(bench.dut.clk)
            await bench.cycles(bench.random.randrange(8))
            bench.log.info("reset at cycle %d with %d reads open, %d reads and %d events since "
                           "the crowd started, %d timers live", bench.cycle,
                           bench.memory.reads_open, bench.memory.counts["reads"] - reads,
                           bench.model.stats["events"] - events, bench.model.live_count())
            old = [(handle, bench.model.timers[handle].owner)
                   for handle in bench.live_handles()[:6]] + [(hot[0].handle, hot[0].owner)]

            start_cmd = await reset_in_traffic(bench)
            await errors_on(bench, quota=16, ring_log2=6, prescale=8, reset=False)
            await bench.drain()
            reply = bench.answers.get((0, start_cmd.cookie))
            bench.check(reply is not None and reply[0].status == fmt.OK,
                        f"START offered in the first cycle after reset answered "
                        f"{reply and fmt.STATUS_NAMES.get(reply[0].status)}")
            for handle, owner in old:
                await bench.expect(1 % geo.ports, fmt.STOP, fmt.STALE, owner, handle)
            await Traffic(bench, Mix(durations=(20, 400), short=0.3)).run(300)
            await bench.drain()
            await bench.expire_all()
            await bench.quiesce()


@pyuvm.test()
class ResetAssertOutputs(UtmTest):
    """rst_n falls between two clock edges while responses and memory are
    held back, so that response and memory valids are high. Every handshake
    output must be low 1 ns later, before the next edge."""

    async def body(self, bench):
        dut = bench.dut
        for round_number in range(2):
            await bench.bring_up(prescale=4, owners=[0], quota=64, ring_log2=6)
            geo = bench.geo
            wanted = ("m_rsp_tvalid", "m_axi_arvalid", "m_axi_awvalid")

            def high_now():
                return [name for name in wanted if set(str(getattr(dut, name).value)) != {"0"}]

            # responses held first, then memory, with timers falling due
            for port in range(geo.ports):
                bench.streams.ready_chance[port] = 0.0
            for index in range(24):
                bench.send(index % geo.ports, fmt.START, 0, 0, index % 3, index)
            start = bench.cycle
            while "m_rsp_tvalid" not in high_now() and bench.cycle - start < 4000:
                await RisingEdge(dut.clk)
            bench.memory.ready_chance = 0.0
            for index in range(24):
                bench.send(index % geo.ports, fmt.START, 0, 0, index % 3, index)
            start = bench.cycle
            while len(high_now()) < 2 and bench.cycle - start < 4000:
                await RisingEdge(dut.clk)
            bench.check(len(high_now()) >= 2, f"only {high_now()} of {wanted} high under back-pressure")
            await bench.cycles(1 + bench.random.randrange(8))

            # drop rst_n in the middle of a cycle
            await SimTimer(3 + 2 * round_number, unit="ns")
            before = [name for name in RESET_QUIET if set(str(getattr(dut, name).value)) != {"0"}]
            dut.rst_n.value = 0
            bench.streams.flush()
            bench.model = None
            await SimTimer(1, unit="ns")
            after = [name for name in RESET_QUIET if set(str(getattr(dut, name).value)) != {"0"}]
            bench.log.info("reset at cycle %d: high before %s, 1 ns after %s",
                           bench.cycle, before, after)
            await bench.cycles(8)
            bench.memory.ready_chance = 1.0
            for port in range(geo.ports):
                bench.streams.ready_chance[port] = 1.0
            bench.check(not after, f"{', '.join(after)} still high 1 ns after rst_n fell")

        await bench.bring_up(prescale=4, owners=[0], quota=64, ring_log2=6)
        await start_many(bench, 20, 0, 30)
        await bench.expire_all()
        await bench.quiesce()
