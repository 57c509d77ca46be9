# ============================================================================
# test_lcache_random.py
# Model-based random and directed tests of the leaf cache
# ============================================================================

import cocotb
import pyuvm
from pyuvm import uvm_test

from lcache_env import COMMAND_MSHRS, NOW, LcacheEnv, coverage_holes
from lcache_ref import (ARMED, ERR_FILL, ERR_WRITEBACK, FREE, OP_EXPIRE, OP_FENCE_CLEAR,
                        OP_HARVEST, OP_REBUILD, OP_RESTART, OP_START, OP_STOP, OP_SWEEP,
                        RES_DONE, RES_PARKED, RES_RETRY, RESERVED, ST_FENCED, ST_OK, ST_STALE,
                        entry_fields)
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


def finished_after_wait(op):
    """Issued behind an older operation of its block that missed, an
    operation may park or be retried before it completes once."""
    *waits, last = op["results"]
    return last == RES_DONE and all(result in (RES_PARKED, RES_RETRY) for result in waits)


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
    every kind retry and two EXPIREs park on the held MSHRs. Further EXPIREs
    park in the waiting entries without a read, and one more than these
    hold is retried. A command miss meanwhile is retried even when a
    command MSHR has freed, and each EXPIRE that waited is read before it."""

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

        waits = len(bench.dut.u_mshr.wait_valid_q)
        waiting = []
        for block in cold[20:20 + waits]:
            bench.plant_for(OP_EXPIRE, block)
            waiting.append(bench.command(OP_EXPIRE, block))
            assert await bench.settle(waiting[-1]) == RES_PARKED, \
                f"{bench._text(waiting[-1])} with all 16 MSHRs open did not wait"
        assert not any(bench.reads_of(op["block"]) for op in waiting), \
            "a waiting EXPIRE read its block with every MSHR open"
        bench.plant_for(OP_EXPIRE, cold[20 + waits])
        extra = bench.command(OP_EXPIRE, cold[20 + waits])
        assert await bench.settle(extra) == RES_RETRY, \
            f"{bench._text(extra)} with every waiting entry taken was not retried"

        # a freed command MSHR goes to the first waiting EXPIRE
        late = cold[21 + waits]
        bench.plant_for(OP_STOP, late)
        bench.release(cold[0])
        await bench.wait_for(lambda: bench.reads_of(waiting[0]["block"]), 2000,
                             "the first waiting EXPIRE's read")
        stop = bench.command(OP_STOP, late)
        assert await bench.settle(stop) == RES_RETRY, \
            f"{bench._text(stop)} opened an MSHR while EXPIREs waited"

        for block in cold[:20]:
            bench.release(block)
        await bench.wait_for(lambda: all(bench.reads_of(op["block"]) for op in waiting), 6000,
                             "every waiting EXPIRE's read")
        first_late = bench.reads_of(late)
        assert not first_late or first_late[0] > max(bench.reads_of(op["block"])[0]
                                                     for op in waiting), \
            "a command read went out ahead of a waiting EXPIRE"


# ----------------------------------------------------------------------------
# Protocol model cases
# ----------------------------------------------------------------------------


@pyuvm.test()
class HarvestStartStop(LcacheTest):
    """PM-1. HARVEST, START and STOP of one slot of a missing block, with the
    fill answered as early as memory allows. The model's race (START retried
    on the pinned line, STOP overtaking it) cannot arise under the issue rule,
    which parks or retries START and STOP behind the HARVEST until its replay. The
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
            assert finished_after_wait(op), \
                f"{bench._text(op)} answered {op['results']} behind the HARVEST"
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
        assert finished_after_wait(second), \
            f"STOP behind the replayed START answered {second['results']}"
        assert second["status"] == ST_OK, "STOP ran before the START it follows"
        for block in cold[1:COMMAND_MSHRS]:
            bench.release(block)


def offer(bench, op, delay=0):
    """Offer one operation by hand, presented after a delay, as a window
    whose choice waits in its issue register."""
    assert bench.offer is None, "an offer is pending"
    op["replay"] = int(op["state"] == "notified")
    if "win" not in op:
        op["win"] = bench.win_free.pop(0)
    bench._issue_allowed(op)
    op["state"] = "offered"
    bench.offer = op
    bench.offer_from = bench.cycle + delay


@pyuvm.test()
class RetryThenHeldIssue(LcacheTest):
    """The pipeline model's case. A parks and its fill pins the line. B,
    chosen while A was in flight, reaches the pinned line and is retried.
    A's replay unpins the line, and C, chosen before B's retry came back, is
    handed over after it. C must not run ahead of B."""

    async def scenario(self, bench):
        bench.set_knobs(issue=0.0, ar_ready=1.0, read_latency=(20, 30))
        block = bench.cold_blocks()[0]
        bench.plant_block(block, [ARMED] * bench.g.d, deadline=NOW + 500)
        bench.hold(block)
        first = bench.command(OP_RESTART, block, offset=0)
        second = bench.command(OP_STOP, block, offset=1)
        third = bench.command(OP_RESTART, block, offset=1)

        offer(bench, first)
        await bench.wait_for(lambda: first["state"] == "inflight", 20, "the issue of A")
        offer(bench, second, delay=1000)
        await bench.wait_for(lambda: first["results"], 20, "the result of A")
        assert first["results"] == [RES_PARKED]
        bench.release(block)
        await bench.wait_for(lambda: first["state"] == "notified", 300, "the fill notice")
        bench.offer_from = bench.cycle
        await bench.wait_for(lambda: second["state"] == "inflight", 20, "the issue of B")
        offer(bench, first)
        await bench.wait_for(lambda: first["state"] == "inflight", 20, "the replay of A")
        offer(bench, third, delay=12)
        await bench.wait_for(lambda: second["results"], 20, "the result of B")
        assert second["results"] == [RES_RETRY], f"B answered {second['results']}"
        assert third["state"] == "offered", "C was handed over before B's retry came back"

        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(20, 30))
        await done(bench, third)
        assert third["results"][0] == RES_RETRY, f"C answered {third['results']}"
        assert second["status"] == ST_OK and third["status"] == ST_STALE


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
        assert finished_after_wait(second) and second["status"] == ST_OK, \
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


EPOCH = 1024


async def prefetched(bench, block, deadline=NOW + 4096):
    """Offer a prefetch listed for a deadline and wait until its fill data
    has arrived."""
    bench.prefetch_deadline = deadline
    bench.prefetch_offer = block
    await bench.wait_for(lambda: bench.prefetch_offer is None, 200, f"prefetch of {block} taken")
    await bench.wait_for(lambda: any(b == block for _, b in bench.fills_sent), 500,
                         f"fill data of prefetched block {block}")
    await bench.run(20)


@pyuvm.test()
class PrefetchHeld(LcacheTest):
    """Prefetches that park nothing keep their rows in their MSHRs, in as
    many as are free, without a fill notice. An operation on a held block
    joins its MSHR, parks and replays, with no second read."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(5, 20))
        blocks = bench.cold_blocks()[:6]
        for block in blocks:
            bench.plant_for(OP_RESTART, block)
            await prefetched(bench, block)
        resident = bench.resident()
        assert not set(blocks) & resident, f"prefetched {blocks}, resident {sorted(resident)}"
        assert not bench.notices, f"fill notices for prefetches: {bench.notices}"

        for block in blocks:
            op = bench.command(OP_RESTART, block)
            await done(bench, op)
            assert op["results"] == [RES_PARKED, RES_DONE], \
                f"{bench._text(op)} answered {op['results']}"
            assert len(bench.reads_of(block)) == 1, f"block {block} read again"
        assert [b for _, b in bench.notices] == blocks


@pyuvm.test()
class PrefetchHeldJoinedByExpire(LcacheTest):
    """The EXPIRE of a held prefetch joins it. It parks and hides its block
    for the few cycles of the install, and runs without a second read."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(30, 60))
        block = bench.cold_blocks()[0]
        bench.plant_block(block, [ARMED] * bench.g.d, deadline=NOW)
        await prefetched(bench, block)
        assert block not in bench.resident()
        expire = bench.add(OP_EXPIRE, block, deadline=NOW)
        await done(bench, expire)
        assert expire["results"] == [RES_PARKED, RES_DONE]
        assert len(bench.reads_of(block)) == 1
        waited = bench.cycle - expire["issued"][0]
        assert waited < 30, f"the EXPIRE of a held fill took {waited} cycles"
        await level_settled(bench)


@pyuvm.test()
class PrefetchHeldExpires(LcacheTest):
    """A held prefetch that nothing joins is dropped at the second epoch end
    after its listed deadline was reached, without an install or a notice,
    and frees its MSHR. A later operation on the block misses and reads it
    again. A prefetch of a held block renews the hold. A hold listed for a
    later deadline stays."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(5, 20))
        dropped, renewed, later = bench.cold_blocks()[:3]
        for block in (dropped, renewed):
            bench.plant_for(OP_RESTART, block)
            await prefetched(bench, block, deadline=NOW)
        bench.plant_for(OP_RESTART, later)
        await prefetched(bench, later)
        bench.prefetch_deadline = NOW
        for _ in range(4):
            await bench.run(EPOCH // 2)
            bench.prefetch_offer = renewed
        await bench.run(EPOCH)
        assert not {dropped, renewed, later} & bench.resident()
        assert not bench.installs and not bench.notices

        late = bench.command(OP_RESTART, dropped)
        kept = bench.command(OP_RESTART, renewed)
        stays = bench.command(OP_RESTART, later)
        for op in (late, kept, stays):
            await done(bench, op)
        assert len(bench.reads_of(dropped)) == 2, "a dropped prefetch was not read again"
        assert len(bench.reads_of(renewed)) == 1, "a renewed hold was dropped"
        assert len(bench.reads_of(later)) == 1, "a hold of a later deadline was dropped"
        assert stays["results"] == [RES_PARKED, RES_DONE]
        assert late["results"] == [RES_PARKED, RES_DONE]
        assert kept["results"] == [RES_PARKED, RES_DONE]


# ----------------------------------------------------------------------------
# Back-to-back operations on one block
# ----------------------------------------------------------------------------

KINDS = [OP_STOP, OP_RESTART, OP_START, OP_EXPIRE, OP_HARVEST, OP_SWEEP, OP_FENCE_CLEAR]


def plant_mixed(bench, block):
    """A RESERVED slot for a START, timers due at two deadlines and a FREE
    slot, all of owner 1."""
    d = bench.g.d
    states = [RESERVED] + [ARMED] * (d - 2) + [FREE]
    deadlines = [NOW + (3 if offset % 2 else 0) for offset in range(d)]
    bench.plant_block(block, states, deadline=deadlines)


def kind_op(bench, kind, block):
    """One operation of a kind on a block planted by plant_mixed."""
    if kind == OP_START:
        return bench.command(OP_START, block, offset=0)
    if kind == OP_STOP:
        return bench.command(OP_STOP, block, offset=1)
    if kind == OP_RESTART:
        return bench.command(OP_RESTART, block, offset=2, deadline=NOW + 1)
    if kind == OP_EXPIRE:
        return bench.add(OP_EXPIRE, block, deadline=NOW)
    if kind == OP_SWEEP:
        return bench.add(OP_SWEEP, block, owner=1)
    return bench.add(kind, block)


async def quiet(bench, blocks, limit=5000):
    await bench.wait_for(lambda: not any(bench.queues.get(b) for b in blocks), limit,
                         f"the operations of blocks {blocks}")


async def level_settled(bench):
    """Let the last messages pass the reduction, then compare the level."""
    await bench.run(20)
    bench.check_level()


@pyuvm.test()
class BackToBackKinds(LcacheTest):
    """Every kind of operation issued back to back behind an older one of
    its block that hits, misses, meets a fence or loses its line to an
    install in the meantime. The reference checks every result, update,
    event and writeback in window order, and the level entries at the end,
    so each younger operation must see every field the older one wrote."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(10, 40))
        sets = bench.g.cache_blocks // 4
        free = list(bench.cold_blocks())
        rounds = 0
        for state in ("hit", "miss", "fenced", "evicted"):
            for older in KINDS:
                block = free.pop(0)
                plant_mixed(bench, block)
                rivals = []
                if state in ("hit", "evicted"):
                    await done(bench, bench.add(OP_REBUILD, block))
                elif state == "miss":
                    bench.hold(block)
                else:
                    bench.read_errors.add(block)
                    await done(bench, bench.add(OP_REBUILD, block))
                    bench.read_errors.discard(block)
                if state == "evicted":
                    rivals = [b for b in free if b % sets == block % sets][:4]
                    for rival in rivals:
                        free.remove(rival)
                        plant_mixed(bench, rival)
                        bench.hold(rival)
                        bench.add(OP_REBUILD, rival)

                younger = [kind for kind in KINDS if kind != older]
                bench.rng.shuffle(younger)
                unsafe = state == "fenced" or OP_FENCE_CLEAR in [older] + younger[:3]
                ops = [kind_op(bench, kind, block) for kind in [older] + younger
                       if not (kind == OP_START and unsafe)]
                await bench.run(8)
                for rival in rivals:
                    bench.release(rival)
                bench.release(block)
                await quiet(bench, [block] + rivals)
                assert all(op["results"][-1] == RES_DONE for op in ops)
                rounds += 1
        assert rounds == 4 * len(KINDS)


# ----------------------------------------------------------------------------
# Hidden EXPIREs
# ----------------------------------------------------------------------------


@pyuvm.test()
class HiddenExpireEndings(LcacheTest):
    """An EXPIRE that parks hides its block's level entry. Each way it can
    end must leave the entry equal to the block minimum at quiescence: run
    after its fill with older and younger operations around it, a failed
    fill, a failed writeback of the block, a fence clear ahead of it, an
    owner flush behind it and a reset."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, aw_ready=1.0, w_ready=1.0,
                        read_latency=(10, 40))
        cold = bench.cold_blocks()

        # run after the fill, with an older STOP of the minimum parked first
        block = cold[0]
        plant_mixed(bench, block)
        bench.hold(block)
        older = bench.command(OP_STOP, block, offset=2)
        expire = bench.add(OP_EXPIRE, block, deadline=NOW)
        younger = bench.command(OP_RESTART, block, offset=1, deadline=NOW + 2)
        await bench.run(30)
        assert expire["results"] == [RES_PARKED] and bench.hidden.get(block) == 1
        bench.release(block)
        await quiet(bench, [block])
        assert older["status"] == ST_OK and younger["status"] == ST_OK
        await level_settled(bench)

        # failed fill
        block = cold[1]
        plant_mixed(bench, block)
        bench.hold(block)
        bench.read_errors.add(block)
        expire = bench.add(OP_EXPIRE, block, deadline=NOW)
        assert await bench.settle(expire) == RES_PARKED
        bench.release(block)
        await quiet(bench, [block])
        assert expire["status"] == ST_FENCED
        await level_settled(bench)

        # fence clear ahead of a parked EXPIRE, on the block fenced above
        bench.read_errors.discard(block)
        bench.hold(block)
        clear = bench.add(OP_FENCE_CLEAR, block)
        expire = bench.add(OP_EXPIRE, block, deadline=NOW)
        await bench.run(30)
        assert clear["results"] == [RES_PARKED] and expire["results"] == [RES_PARKED], \
            f"fence clear {clear['results']}, EXPIRE {expire['results']}"
        bench.release(block)
        await quiet(bench, [block])
        assert block not in bench.ref.fenced
        await level_settled(bench)

        # owner flush behind a parked EXPIRE
        block = cold[2]
        plant_mixed(bench, block)
        bench.hold(block)
        expire = bench.add(OP_EXPIRE, block, deadline=NOW)
        sweep = bench.add(OP_SWEEP, block, owner=1)
        await bench.run(30)
        assert expire["results"] == [RES_PARKED] and sweep["results"] == [RES_PARKED]
        bench.release(block)
        await quiet(bench, [block])
        await level_settled(bench)

        # failed writeback of the block while the EXPIRE waits for it
        sets = bench.g.cache_blocks // 4
        pool = cold[4:]
        blocks = [each for each in pool if each % sets == pool[0] % sets][:5]
        for each in blocks:
            plant_mixed(bench, each)
            bench.held_writes.add(each)
        seen = len(bench.evictions)
        for each in blocks:
            await done(bench, bench.command(OP_RESTART, each, offset=1, deadline=NOW + 9))
        await bench.wait_for(lambda: [b for _, b in bench.evictions[seen:] if b in blocks], 200,
                             "an eviction")
        victim = [b for _, b in bench.evictions[seen:] if b in blocks][0]
        await bench.wait_for(lambda: bench.writing.get(victim), 500,
                             f"writeback of block {victim}")
        expire = bench.add(OP_EXPIRE, victim, deadline=NOW)
        assert await bench.settle(expire) == RES_PARKED
        bench.write_errors.add(victim)
        bench.release_writes(victim)
        await quiet(bench, [victim])
        assert expire["status"] == ST_FENCED
        for each in blocks:
            bench.release_writes(each)
        await quiet(bench, blocks)
        await bench.run(300)
        await level_settled(bench)

        # reset while an EXPIRE is parked
        block = cold[3]
        plant_mixed(bench, block)
        bench.hold(block)
        expire = bench.add(OP_EXPIRE, block, deadline=NOW)
        assert await bench.settle(expire) == RES_PARKED
        await bench.reset(3)
        expire = bench.add(OP_EXPIRE, block, deadline=NOW)
        await done(bench, expire)
        assert expire["results"] == [RES_PARKED, RES_DONE]


@pyuvm.test()
class SeveralParkedExpires(LcacheTest):
    """With the command MSHRs held, eight EXPIREs of missing blocks all park,
    two on the held MSHRs and six waiting for the shared ones that free.
    Several parked EXPIREs then replay against a slow event queue, so each
    must wait for room for a whole block of events."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(20, 60), event_ready=0.3,
                        drain=0.15)
        cold = bench.cold_blocks()
        commands = await fill_command_mshrs(bench, cold[:COMMAND_MSHRS])
        targets = cold[COMMAND_MSHRS:COMMAND_MSHRS + 8]
        expires = []
        for block in targets:
            bench.plant_block(block, [ARMED] * bench.g.d, deadline=NOW)
            bench.hold(block)
            expires.append(bench.add(OP_EXPIRE, block, deadline=NOW))
        await bench.run(80)
        parked = [op for op in expires if op["results"][-1:] == [RES_PARKED]]
        assert len(parked) == 8, f"{len(parked)} of eight EXPIREs parked"
        read = [op for op in expires if bench.reads_of(op["block"])]
        assert len(read) == 2, f"{len(read)} EXPIREs read with only the two held MSHRs free"

        for block in cold[:6]:
            bench.release(block)
        await bench.wait_for(lambda: all(bench.reads_of(op["block"]) for op in expires), 3000,
                             "reads of eight parked EXPIREs")
        assert sum(bench.hidden.values()) >= 8
        for block in targets:
            bench.release(block)
        for op in expires:
            await done(bench, op, limit=6000)
        for block in cold[6:COMMAND_MSHRS]:
            bench.release(block)
        for op in commands:
            await done(bench, op, limit=6000)
        assert bench.room_waits, "no EXPIRE waited for event room"


@pyuvm.test()
class HeldPrefetchYields(LcacheTest):
    """R28. Two MSHRs hold prefetch fills that wait for their EXPIREs and
    every shared MSHR is open for a command miss whose fill is held. An
    EXPIRE miss parks and waits, the held prefetch listed for the later
    deadline gives up its MSHR and is installed, the other stays held, and
    the EXPIRE completes without any command fill completing."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(5, 20))
        cold = bench.cold_blocks()
        prefetches = cold[COMMAND_MSHRS:COMMAND_MSHRS + 2]
        for number, block in enumerate(prefetches):
            bench.plant_block(block, [ARMED] * bench.g.d, deadline=NOW + 100)
            await prefetched(bench, block, deadline=NOW + 100 * (number + 1))
        assert not set(prefetches) & bench.resident(), "prefetch fills were not held"
        commands = await fill_command_mshrs(bench, cold[:COMMAND_MSHRS])

        target = cold[COMMAND_MSHRS + 2]
        bench.plant_block(target, [ARMED] * bench.g.d, deadline=NOW)
        expire = bench.add(OP_EXPIRE, target, deadline=NOW)
        await bench.wait_for(lambda: RES_PARKED in expire["results"], 400,
                             "the EXPIRE parked with the command fills held")
        assert all(op["results"] == [RES_PARKED] for op in commands), \
            "a command completed while its fill was held"
        await bench.wait_for(lambda: prefetches[1] in bench.resident(), 400,
                             "the later held prefetch installed")
        await done(bench, expire)
        assert prefetches[0] not in bench.resident(), "both held prefetches gave up"
        await level_settled(bench)

        for block in cold[:COMMAND_MSHRS]:
            bench.release(block)
        for op in commands:
            await done(bench, op, limit=6000)


# Error beat minus fence clear handshake, in cycles, for FenceClearRace, and
# what opened the failing fill. An error that reaches the leaf cache at most
# two cycles after the handshake left the memory port no later than the
# clear's write response.
RACE_ROUNDS = ((-4, "stop"), (-1, "stop"), (0, "stop"), (1, "stop"), (2, "stop"), (3, "stop"),
               (4, "stop"), (7, "stop"), (1, "prefetch"), (2, "prefetch"), (4, "prefetch"))
RACE_BEFORE = 2


@pyuvm.test()
class FenceClearRace(LcacheTest):
    """A fill error fences a block while a fence clear of it enters the
    window in the cycles around the error beat. A clear whose write was
    answered after the error response clears the fence, and a clear
    answered before it leaves the fence. A clear that parked on a failing
    prefetch fill refills the block itself on its replay."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(5, 10))
        cold = bench.cold_blocks()
        judged = {"before": 0, "after": 0}
        for index, (delta, opener) in enumerate(RACE_ROUNDS):
            block = cold[index]
            bench.plant_for(OP_STOP, block)
            bench.hold(block)
            bench.read_errors.add(block)
            stop = None
            if opener == "stop":
                stop = bench.command(OP_STOP, block)
                assert await bench.settle(stop) == RES_PARKED
            else:
                bench.prefetch_offer = block
                await bench.wait_for(lambda: bench.prefetch_offer is None, 200,
                                     f"prefetch of {block} taken")
            await bench.run(20)

            # the LOST events of the last round leave first, so that the
            # clear is not held back for event room
            await bench.wait_for(lambda: bench.buffer == 0 and not bench.expect["event"], 3000,
                                 "the event buffer drained")

            # the held read is answered in the cycle after its release, and
            # the window may issue the clear in the cycle after its entry
            release_at = bench.cycle + 8
            entry_at = release_at + 1 - delta
            bench.fence_entry = (entry_at, block)
            clear = None
            while clear is None or bench.cycle <= release_at:
                if bench.cycle == release_at:
                    bench.release(block)
                if bench.cycle == entry_at:
                    clear = bench.add(OP_FENCE_CLEAR, block)
                await bench.step()
            await bench.wait_for(lambda: block in bench.error_beats, 100, "the error beat")
            bench.read_errors.discard(block)
            actual = bench.error_beats[block] - entry_at
            after = actual <= RACE_BEFORE
            clear["void"] = not after
            judged["after" if after else "before"] += 1
            await quiet(bench, [block])
            bench.fence_entry = None
            bench.dut._log.info("%s fill, error %+d cycles from the handshake: clear %s, "
                                "results %s", opener, actual, "acted" if after else "void",
                                clear["results"])
            if stop is not None:
                assert stop["status"] == ST_FENCED, f"STOP of the failed fill: {stop['results']}"
            assert (block in bench.ref.fenced) != after, \
                f"error beat {actual} cycles after the clear's handshake: block " \
                f"{'still' if block in bench.ref.fenced else 'not'} fenced, clear {clear['results']}"
            if opener == "prefetch" and after:
                assert clear["results"] == [RES_PARKED, RES_PARKED, RES_DONE], \
                    f"clear on the failing prefetch fill answered {clear['results']}"
            await level_settled(bench)
        assert judged["before"] and judged["after"], f"the rounds did not straddle: {judged}"


@pyuvm.test()
class ClearBehindFailedPrefetch(LcacheTest):
    """A fence clear merges into a prefetch fill that fails, one or two
    cycles before the error beat, so the clear acts, and a STOP of the block
    follows it. The STOP must not complete ahead of the clear, although the
    failed fill leaves no miss register or pinned line of the block for it
    to wait behind. The bench's ordering check judges the results."""

    async def scenario(self, bench):
        bench.set_knobs(issue=1.0, ar_ready=1.0, read_latency=(5, 10))
        cold = bench.cold_blocks()
        for index, delta in enumerate((1, 2, 1, 2)):
            block = cold[index]
            bench.plant_for(OP_STOP, block)
            bench.hold(block)
            bench.read_errors.add(block)
            bench.prefetch_offer = block
            await bench.wait_for(lambda: bench.prefetch_offer is None, 200,
                                 f"prefetch of {block} taken")
            await bench.run(20)
            await bench.wait_for(lambda: bench.buffer == 0 and not bench.expect["event"], 3000,
                                 "the event buffer drained")

            # clear and STOP enter together, before the error beat
            release_at = bench.cycle + 8
            entry_at = release_at + 1 - delta
            bench.fence_entry = (entry_at, block)
            clear = stop = None
            while clear is None or bench.cycle <= release_at:
                if bench.cycle == release_at:
                    bench.release(block)
                if bench.cycle == entry_at:
                    clear = bench.add(OP_FENCE_CLEAR, block)
                    stop = bench.command(OP_STOP, block, offset=1)
                await bench.step()
            await bench.wait_for(lambda: block in bench.error_beats, 100, "the error beat")
            bench.read_errors.discard(block)
            await quiet(bench, [block])
            bench.fence_entry = None
            bench.dut._log.info("round %d: clear %s, STOP %s", index, clear["results"],
                                stop["results"])
            await level_settled(bench)


# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------


@cocotb.test()
async def coverage_closed(dut):
    """Every cover point of the cases above was hit by this run."""
    holes = coverage_holes()
    assert not holes, "coverage holes: " + "; ".join(holes)
