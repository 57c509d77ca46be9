# ============================================================================
# test_lcache_random.py
# Model-based random and directed tests of the leaf cache
# ============================================================================

import cocotb
import pyuvm
from pyuvm import uvm_test

from lcache_env import COMMAND_MSHRS, NOW, LcacheEnv, coverage_holes
from lcache_ref import (ARMED, ERR_FILL, ERR_WRITEBACK, FREE, OP_EXPIRE, OP_FENCE_CLEAR,
                        OP_HARVEST, OP_RESTART, OP_START, OP_STOP, RES_DONE, RES_PARKED,
                        RES_RETRY, RESERVED, ST_FENCED, ST_OK, ST_STALE, entry_fields)
import watchdog

# A fill that waits this long behind retried operations is starved. The bound
# is several times the depth of the pipeline and far below a memory latency.
INSTALL_LIMIT = 32


class LcacheTest(uvm_test):
    """Plants leaf contents, runs one scenario and drains."""

    def build_phase(self):
        self.env = LcacheEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        bench = self.env.bench
        bench.limit = 150_000
        bench.plant()
        await bench.start()
        watchdog.start(bench.dut.clk, bench.limit, type(self).__name__)
        bench.dut._log.info("%s, %d hot blocks", bench.g, len(bench.hot))
        await self.scenario(bench)
        await bench.drain()
        self.drop_objection()

    async def scenario(self, bench):
        raise NotImplementedError


async def done(bench, op, limit=3000):
    await bench.wait_for(lambda: op["results"] and op["results"][-1] == RES_DONE, limit,
                         f"completion of {bench._text(op)}")


async def fill_command_mshrs(bench, blocks):
    """One parked command miss on each block, with the fills held."""
    kinds = [OP_STOP, OP_RESTART, OP_START, OP_HARVEST]
    ops = []
    for index, block in enumerate(blocks):
        kind = kinds[index % len(kinds)]
        bench.plant_for(kind, block)
        bench.hold(block)
        ops.append(bench.command(kind, block))
    for op in ops:
        assert await bench.settle(op) == RES_PARKED, \
            f"{bench._text(op)} missed with MSHRs free and was not parked"
    return ops


def one_set(bench, count):
    """Cold blocks of one cache set, by the low block bits."""
    sets = bench.g.cache_blocks // 4
    cold = bench.cold_blocks()
    return [block for block in cold if block % sets == cold[0] % sets][:count]


# ----------------------------------------------------------------------------
# Random traffic
# ----------------------------------------------------------------------------


@pyuvm.test()
class RandomOperations(LcacheTest):
    """Random operations on more hot blocks than lines, so that fills,
    dirty and clean evictions and replays mix."""

    async def scenario(self, bench):
        for _ in range(6):
            for _ in range(60):
                bench.random_op()
            await bench.run(600)


@pyuvm.test()
class FastMemory(LcacheTest):
    """Short memory latency and eager issue: hits back to back."""

    async def scenario(self, bench):
        bench.set_knobs(read_latency=(2, 12), write_latency=(2, 12), issue=1.0,
                        event_ready=0.95, drain=0.9)
        for _ in range(4):
            for _ in range(80):
                bench.random_op(bench.rng.choice(bench.hot[:3]))
            await bench.run(300)


@pyuvm.test()
class EventBackPressure(LcacheTest):
    """A slow event queue: EXPIREs wait for room, events stall on ready."""

    async def scenario(self, bench):
        bench.set_knobs(event_ready=0.2, drain=0.05)
        for _ in range(4):
            for block in bench.hot[:6]:
                bench.random_op(block)
                bench.add(OP_EXPIRE, block, deadline=0x8000_0103)
            await bench.run(800)


@pyuvm.test()
class ExpireTies(LcacheTest):
    """Blocks full of timers due at one deadline. Each EXPIRE fills half
    the event buffer, so the next one waits for room."""

    async def scenario(self, bench):
        bench.set_knobs(event_ready=0.3, drain=0.04)
        blocks = bench.cold_blocks()[:6]
        for block in blocks:
            bench.plant_block(block, [ARMED] * bench.g.d, deadline=NOW)
            bench.command(OP_EXPIRE, block)
        await bench.run(400)
        for block in blocks:
            bench.command(OP_STOP, block, offset=bench.g.d - 1)
        await bench.drain()
        assert bench.room_waits, "no EXPIRE waited for event buffer room"


@pyuvm.test()
class ErrorsUnderLoad(LcacheTest):
    """Random operations while two hot blocks fail every fill and two others
    every writeback. Each failure fences its block once, and every later
    operation of a fenced block completes FENCED."""

    async def scenario(self, bench):
        picks = bench.rng.sample(bench.hot, 4)
        bench.read_errors.update(picks[:2])
        bench.write_errors.update(picks[2:])
        for _ in range(5):
            for block in picks:
                bench.random_op(block)
            for _ in range(60):
                bench.random_op()
            await bench.run(600)
        await bench.drain()
        fenced = [block for _, _, block in bench.fences]
        assert len(fenced) == len(set(fenced)), f"a block was fenced twice: {fenced}"
        assert set(fenced) <= set(picks) and set(picks[:2]) <= set(fenced), \
            f"fenced {fenced}, failing {picks}"


@pyuvm.test()
class SweepAndFenceClear(LcacheTest):
    """Random operations with sweeps, rebuilds and fence clears, while two
    hot blocks fail their fills. Fence clears of those blocks fail again
    until memory recovers, and then deliver their timers as LOST events and
    unfence them."""

    async def scenario(self, bench):
        picks = bench.rng.sample(bench.hot, 2)
        bench.read_errors.update(picks)
        for round_ in range(6):
            if round_ == 3:
                bench.read_errors.clear()
            for block in picks:
                bench.random_op(block)
                bench.add(OP_FENCE_CLEAR, block)
            for _ in range(60):
                bench.random_op(extended=True)
            await bench.run(600)
        await bench.drain()
        fenced = [block for _, kind, block in bench.fences if kind == ERR_FILL]
        assert set(picks) <= set(fenced), f"fenced {fenced}, failing {picks}"
        assert not set(picks) & bench.ref.fenced, "a fence clear did not unfence its block"
        unfenced = {block for _, kind, block in bench.fences if kind == 0}
        assert set(picks) <= unfenced, f"unfenced {unfenced}, cleared {picks}"


@pyuvm.test()
class ResetInTraffic(LcacheTest):
    """Reset with fills, writebacks and events in flight."""

    async def scenario(self, bench):
        for _ in range(2):
            for _ in range(60):
                bench.random_op()
            await bench.run(bench.rng.randint(200, 700))
            await bench.reset(bench.rng.randint(1, 3))
        for _ in range(60):
            bench.random_op()
        await bench.run(500)


# ----------------------------------------------------------------------------
# MSHR pools
# ----------------------------------------------------------------------------


@pyuvm.test()
class MshrsFull(LcacheTest):
    """Fourteen command misses hold the command MSHRs. Further commands of
    every kind retry, two EXPIREs park on the held MSHRs, and a third EXPIRE
    retries."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0)
        cold = bench.cold_blocks()
        await fill_command_mshrs(bench, cold[:COMMAND_MSHRS])

        late = []
        for kind, block in zip([OP_START, OP_STOP, OP_RESTART, OP_HARVEST], cold[14:18]):
            bench.plant_for(kind, block)
            late.append(bench.command(kind, block))
        for op in late:
            assert await bench.settle(op) == RES_RETRY, \
                f"{bench._text(op)} with the command MSHRs full was not retried"

        expires = []
        for block in cold[18:20]:
            bench.plant_for(OP_EXPIRE, block)
            bench.hold(block)
            expires.append(bench.command(OP_EXPIRE, block))
        for op in expires:
            assert await bench.settle(op) == RES_PARKED, \
                f"{bench._text(op)} did not park on a held MSHR"

        bench.plant_for(OP_EXPIRE, cold[20])
        extra = bench.command(OP_EXPIRE, cold[20])
        assert await bench.settle(extra) == RES_RETRY, \
            f"{bench._text(extra)} with all 16 MSHRs open was not retried"

        for block in cold[:20]:
            bench.release(block)


# ----------------------------------------------------------------------------
# Protocol model cases
# ----------------------------------------------------------------------------


@pyuvm.test()
class HarvestStartStop(LcacheTest):
    """PM-1. HARVEST, START and STOP of one slot of a missing block, with the
    fill answered as early as memory allows. The model's race (START retried
    on the pinned line, STOP overtaking it) cannot arise under the issue rule,
    which holds START and STOP until the HARVEST replay has completed. The
    test checks that order and that each command then hits at once."""

    async def scenario(self, bench):
        bench.set_knobs(read_latency=(0, 0), ar_ready=1.0, issue=1.0)
        block = bench.cold_blocks()[0]
        offset = bench.rng.randrange(bench.g.d)
        states = [ARMED] * bench.g.d
        states[offset] = FREE
        bench.plant_block(block, states, deadline=NOW + 1000)

        harvest = bench.add(OP_HARVEST, block)
        start = bench.command(OP_START, block, offset=offset)
        stop = bench.add(OP_STOP, block, offset=offset, gen=start["gen"], owner=start["owner"])
        again = bench.add(OP_RESTART, block, offset=offset, gen=start["gen"],
                          owner=start["owner"], deadline=NOW + 9)
        await done(bench, again)

        assert harvest["results"] == [RES_PARKED, RES_DONE], \
            f"HARVEST answered {harvest['results']}, expected a park and a replay"
        for op in (start, stop, again):
            assert op["results"] == [RES_DONE], \
                f"{bench._text(op)} answered {op['results']} after the replay"
        assert stop["status"] == ST_OK, "STOP of the started timer failed"
        assert again["status"] == ST_STALE, "RESTART of the stopped timer succeeded"


@pyuvm.test()
class RetryThenFreedMshr(LcacheTest):
    """PM-2, OKAY case. With the command MSHRs held, A misses and is retried,
    and a held fill completes before A is issued again. In the model a
    younger B of the block took the freed MSHR and overtook A. Under the issue
    rule B waits for A's completion, so A must park on the freed MSHR, and B
    must then see A's effect."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(20, 60))
        cold = bench.cold_blocks()
        await fill_command_mshrs(bench, cold[:COMMAND_MSHRS])

        block = cold[COMMAND_MSHRS]
        bench.plant_for(OP_START, block)
        first = bench.command(OP_START, block)
        second = bench.add(OP_STOP, block, gen=first["gen"], owner=first["owner"])
        assert await bench.settle(first) == RES_RETRY, \
            "START with the command MSHRs full was not retried"
        bench.release(cold[0])
        await done(bench, second)

        assert RES_PARKED in first["results"], "START never parked on the freed MSHR"
        assert first["results"][-1] == RES_DONE
        assert second["results"] == [RES_DONE], \
            f"STOP behind the replayed START answered {second['results']}"
        assert second["status"] == ST_OK, "STOP ran before the START it follows"
        for block in cold[1:COMMAND_MSHRS]:
            bench.release(block)


@pyuvm.test()
class RetryThenFailedFill(LcacheTest):
    """PM-2, SLVERR case. As above, but the held fill that frees the MSHR
    is answered SLVERR. Its block is fenced, its parked command completes
    FENCED after the fill notice, and the freed MSHR then takes A, so that B
    sees A's effect."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(20, 60))
        cold = bench.cold_blocks()
        parked = await fill_command_mshrs(bench, cold[:COMMAND_MSHRS])

        block = cold[COMMAND_MSHRS]
        bench.plant_for(OP_START, block)
        first = bench.command(OP_START, block)
        second = bench.add(OP_STOP, block, gen=first["gen"], owner=first["owner"])
        assert await bench.settle(first) == RES_RETRY, \
            "START with the command MSHRs full was not retried"
        bench.read_errors.add(cold[0])
        bench.release(cold[0])
        await done(bench, second)

        assert parked[0]["results"] == [RES_PARKED, RES_DONE] \
            and parked[0]["status"] == ST_FENCED, \
            f"command of the failed fill: {parked[0]['results']}"
        assert [(kind, b) for _, kind, b in bench.fences] == [(ERR_FILL, cold[0])]
        assert cold[0] not in bench.resident(), "a failed fill was installed"
        assert RES_PARKED in first["results"], "START never parked on the freed MSHR"
        assert second["results"] == [RES_DONE] and second["status"] == ST_OK, \
            f"STOP behind the replayed START answered {second['results']}"
        for block in cold[1:COMMAND_MSHRS]:
            bench.release(block)


@pyuvm.test()
class InstallUnderHit(LcacheTest):
    """PM-4. One set is full and every resident block of it is hit back to
    back while a fill of a fifth block of the set becomes ready, at a
    different cycle in each round. The install must take a victim with no
    operation in flight, and every hit must act on its own block, which the
    model checks on results, updates and writebacks."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(5, 20))
        blocks = one_set(bench, 5)
        for block in blocks:
            bench.plant_block(block, [ARMED] * bench.g.d,
                              deadline=[NOW + 100 + 7 * k for k in range(bench.g.d)])
        for block in blocks[:4]:
            await done(bench, bench.command(OP_RESTART, block))

        for round_ in range(8):
            await bench.wait_for(lambda: not any(bench.queues.get(b) for b in blocks), 3000,
                                 "the end of the last round's hits")
            resident = [block for block in blocks if block in bench.resident()]
            missing = [block for block in blocks if block not in resident]
            assert len(resident) == 4 and len(missing) == 1, \
                f"round {round_}: resident {resident}, expected four of {blocks}"
            bench.hold(missing[0])
            miss = bench.command(OP_RESTART, missing[0])
            assert await bench.settle(miss) == RES_PARKED
            evicted = len(bench.evictions)
            notices = len(bench.notices)

            for cycle in range(2000):
                if cycle == 6 + round_:
                    bench.release(missing[0])
                if any(block == missing[0] for _, block in bench.notices[notices:]):
                    break
                for block in resident:
                    if not bench.queues.get(block):
                        bench.command(OP_RESTART, block,
                                      offset=bench.rng.randrange(bench.g.d))
                await bench.step()
            await done(bench, miss)

            victims = [block for _, block in bench.evictions[evicted:]]
            assert victims and set(victims) <= set(resident), \
                f"round {round_}: install of block {missing[0]} evicted {victims}"


@pyuvm.test()
class FillAmongRetries(LcacheTest):
    """PM-5. With the command MSHRs held, operations of other missing blocks
    are retried on every issue slot while one held fill returns. The install
    must not be starved, and every operation must complete."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(20, 60))
        cold = bench.cold_blocks()
        parked = await fill_command_mshrs(bench, cold[:COMMAND_MSHRS])

        spinning = []
        for block in cold[COMMAND_MSHRS:COMMAND_MSHRS + 6]:
            bench.plant_for(OP_RESTART, block)
            spinning.append(bench.command(OP_RESTART, block))
        await bench.run(60)
        retries = sum(op["results"].count(RES_RETRY) for op in spinning)
        assert retries >= 15, f"only {retries} retries in 60 cycles"

        bench.release(cold[0])
        await bench.wait_for(lambda: any(b == cold[0] for _, b in bench.fills_sent), 500,
                             f"fill data of block {cold[0]}")
        sent = [cycle for cycle, block in bench.fills_sent if block == cold[0]][0]
        await bench.wait_for(lambda: any(b == cold[0] for _, _, b in bench.installs),
                             INSTALL_LIMIT + 1, f"install of block {cold[0]}")
        installed = [cycle for cycle, _, block in bench.installs if block == cold[0]][0]
        bench.dut._log.info("install %d cycles after the last fill beat", installed - sent)
        await done(bench, parked[0])

        for block in cold[1:COMMAND_MSHRS]:
            bench.release(block)
        for op in spinning:
            await done(bench, op, limit=5000)


@pyuvm.test()
class FillErrorInFlight(LcacheTest):
    """PM-6. A fill answered SLVERR with one parked operation and younger
    ones of the block waiting behind it. The fill notice is sent, the replay
    and every younger operation complete FENCED, a START is delivered as a
    LOST event, the markers return, and the block is read once and never
    installed."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(20, 60))
        block = bench.cold_blocks()[0]
        states = [ARMED] * bench.g.d
        states[1] = RESERVED
        bench.plant_block(block, states, deadline=NOW + 77)
        bench.hold(block)
        bench.read_errors.add(block)

        parked = bench.command(OP_RESTART, block)
        assert await bench.settle(parked) == RES_PARKED
        younger = [bench.command(OP_STOP, block, offset=2),
                   bench.command(OP_EXPIRE, block),
                   bench.command(OP_START, block, offset=1),
                   bench.command(OP_HARVEST, block)]
        await bench.run(30)
        bench.release(block)
        for op in younger:
            await done(bench, op)

        assert parked["results"] == [RES_PARKED, RES_DONE] and parked["status"] == ST_FENCED
        for op in younger:
            assert op["results"] == [RES_DONE] and op["status"] == ST_FENCED, \
                f"{bench._text(op)} answered {op['results']}"
        assert [b for _, b in bench.notices] == [block], "fill notice of the failed fill"
        assert len(bench.reads_of(block)) == 1 and block not in bench.resident()
        assert [(kind, b) for _, kind, b in bench.fences] == [(ERR_FILL, block)]


@pyuvm.test()
class FillAfterWriteback(LcacheTest):
    """PM-7, OKAY case. A dirty block is evicted with its write response
    held and then missed again. No read of it may be issued before the
    write response."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, aw_ready=1.0, w_ready=1.0,
                        read_latency=(5, 20))
        blocks = one_set(bench, 5)
        for block in blocks:
            bench.plant_for(OP_RESTART, block)
            bench.held_writes.add(block)
        for block in blocks:
            await done(bench, bench.command(OP_RESTART, block))
        await bench.wait_for(lambda: bench.evictions, 200, "an eviction")
        victim = bench.evictions[0][1]
        await bench.wait_for(lambda: bench.writing.get(victim), 500,
                             f"writeback of block {victim}")

        reads = len(bench.reads_of(victim))
        again = bench.command(OP_RESTART, victim, offset=1)
        await bench.run(400)
        assert len(bench.reads_of(victim)) == reads, \
            f"block {victim} read again while its write response was held"
        assert not again["results"] or again["results"][-1] != RES_DONE, \
            f"{bench._text(again)} completed without a fill"
        bench.release_writes(victim)
        await done(bench, again)
        assert len(bench.reads_of(victim)) == reads + 1
        for block in blocks:
            bench.release_writes(block)


@pyuvm.test()
class WritebackError(LcacheTest):
    """PM-7, SLVERR case. A dirty block is evicted with its write response
    held and then missed again, and the write is answered SLVERR. The block
    is fenced, every ARMED entry of the evicted row leaves as a LOST event,
    the waiting miss is dropped without a read and its command completes
    FENCED."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, aw_ready=1.0, w_ready=1.0,
                        read_latency=(5, 20), event_ready=0.4)
        blocks = one_set(bench, 5)
        for block in blocks:
            bench.plant_for(OP_RESTART, block)
            bench.held_writes.add(block)
        for block in blocks:
            await done(bench, bench.command(OP_RESTART, block))
        await bench.wait_for(lambda: bench.evictions, 200, "an eviction")
        victim = bench.evictions[0][1]
        await bench.wait_for(lambda: bench.writing.get(victim), 500,
                             f"writeback of block {victim}")

        reads = len(bench.reads_of(victim))
        again = bench.command(OP_RESTART, victim, offset=1)
        assert await bench.settle(again) == RES_PARKED
        bench.write_errors.add(victim)
        bench.release_writes(victim)
        await done(bench, again)
        await bench.run(200)

        assert again["results"] == [RES_PARKED, RES_DONE] and again["status"] == ST_FENCED
        assert len(bench.reads_of(victim)) == reads, "a fenced block was read again"
        assert [(kind, b) for _, kind, b in bench.fences] == [(ERR_WRITEBACK, victim)]
        armed = sum(1 for word in bench.evicted_rows[victim] if entry_fields(word)[0] == ARMED)
        assert armed > 0, "the evicted row held no timer; test is void"
        later = bench.command(OP_STOP, victim, offset=3)
        await done(bench, later)
        assert later["status"] == ST_FENCED
        for block in blocks:
            bench.release_writes(block)


@pyuvm.test()
class MissOnPrefetch(LcacheTest):
    """PM-8. A prefetch opens an MSHR, and a miss on the block while its fill
    is outstanding parks on that MSHR without a second read. The fill notice
    carries the parked operation, and its replay hits."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(5, 20))
        block = bench.cold_blocks()[0]
        bench.plant_for(OP_RESTART, block)

        bench.hold(block)
        bench.prefetch_offer = block
        await bench.wait_for(lambda: bench.reads_of(block), 200, f"prefetch read of {block}")
        op = bench.command(OP_RESTART, block)
        assert await bench.settle(op) == RES_PARKED
        await bench.run(50)
        bench.release(block)
        await done(bench, op)
        assert op["results"] == [RES_PARKED, RES_DONE], f"answered {op['results']}"
        assert len(bench.reads_of(block)) == 1, "second read of a block being prefetched"
        assert [b for _, b in bench.notices] == [block]


@pyuvm.test()
class PrefetchOnly(LcacheTest):
    """Prefetches that park nothing. Each is installed without a fill notice
    and the next operation on the block hits, also after an operation has
    run on an earlier prefetched line."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(5, 20))
        for block in bench.cold_blocks()[:3]:
            bench.plant_for(OP_RESTART, block)
            bench.prefetch_offer = block
            await bench.wait_for(lambda: bench.prefetch_offer is None, 200,
                                 f"prefetch of {block} taken")
            await bench.wait_for(lambda: block in bench.resident(), 500,
                                 f"install of prefetched block {block}")
            await bench.run(20)
            hit = bench.command(OP_RESTART, block)
            await done(bench, hit)
            assert hit["results"] == [RES_DONE], f"{bench._text(hit)} answered {hit['results']}"
            assert len(bench.reads_of(block)) == 1
            await bench.run(50)
        assert not bench.notices, f"fill notices for prefetches: {bench.notices}"


# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------


@cocotb.test()
async def coverage_closed(dut):
    """Every cover point of the cases above was hit by this run."""
    holes = coverage_holes()
    assert not holes, "coverage holes: " + "; ".join(holes)
