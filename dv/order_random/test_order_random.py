# ============================================================================
# test_order_random.py
# Model-based random tests of the operation window
# ============================================================================

import cocotb
import pyuvm
from pyuvm import uvm_test

from order_env import OrderEnv, coverage_holes
from order_ref import OPC_RESTART, OPC_START, OPC_STOP, WIN_COMMAND, WIN_SWEEP
import watchdog


class OrderTest(uvm_test):
    """Runs one scenario from reset and ends with a full drain."""

    def build_phase(self):
        self.env = OrderEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        bench = self.env.bench
        bench.limit = 120_000
        await bench.start()
        watchdog.start(bench.dut.clk, bench.limit, type(self).__name__)
        bench.dut._log.info("%s, hot blocks %s", bench.g, bench.hot_blocks)
        await self.scenario(bench)
        await bench.drain()
        done = sum(o.state == "done" for o in bench.all)
        bench.dut._log.info("%d operations ended, %d cycles", done, bench.cycle)
        assert done > 0, "no operation ran"
        self.drop_objection()

    async def scenario(self, bench):
        raise NotImplementedError


@pyuvm.test()
class RandomTraffic(OrderTest):
    """Mixed commands on a few blocks with hits, misses, retries, expiries
    and harvests, and a leaf cache that stalls at random."""

    async def scenario(self, bench):
        bench.seed_stash(12)
        bench.queue_random(60, mix=(0.6, 0.2, 0.2))
        await bench.run(600)
        bench.queue_random(500)
        await bench.run(4000)


@pyuvm.test()
class MissHeavy(OrderTest):
    """Every first touch misses, fills are slow and MSHRs are few, so
    operations park, retry and replay."""

    async def scenario(self, bench):
        bench.set_knobs(hit=0.0, mshrs=2, fill=(50, 300), evict=0.05, park=0.6,
                        latency=(1, 12))
        bench.seed_stash(12)
        bench.queue_random(40, mix=(0.7, 0.15, 0.15))
        await bench.run(800)
        bench.queue_random(300)
        await bench.run(5000)


@pyuvm.test()
class RestartMerging(OrderTest):
    """Runs of RESTARTs on few handles while the leaf cache holds back, and
    RESTART, EXPIRE, RESTART on one handle, which must not merge."""

    async def scenario(self, bench):
        bench.seed_stash(8)
        bench.queue_random(8, mix=(1.0, 0.0, 0.0))
        await bench.run(300)
        for _ in range(30):
            bench.set_knobs(expire=0.0)
            await bench.expire_idle()
            bench.set_knobs(op_ready=0.0, expire=0.0)
            slot, gen, owner = bench.rng.choice(bench.live[-8:])
            handle = (gen << 20) | slot
            for _ in range(bench.rng.randint(2, 4)):
                bench.commands.append({"opcode": OPC_RESTART, "handle": handle, "owner": owner})
            await bench.run(12)
            bench.commands.append({"opcode": OPC_RESTART, "handle": handle, "owner": owner})
            await bench.run(6)
            bench.request_expire(slot >> bench.g.d_bits, bench.rng.getrandbits(32))
            await bench.run(4)
            bench.commands.append({"opcode": OPC_RESTART, "handle": handle, "owner": owner})
            await bench.run(10)
            bench.set_knobs(op_ready=0.9, expire=0.0)
            await bench.run(60)


@pyuvm.test()
class WindowFullOfStarts(OrderTest):
    """STARTs fill the window while the stash is empty, holding every gate
    entry, and STOPs wait behind them; a HARVEST must still enter, and the
    STARTs then complete from its slots."""

    async def scenario(self, bench):
        # Sweep steps hold entries that take no response slot, so commands
        # are still offered into the full window where four ports have only
        # as many slots as the window has entries.
        bench.set_knobs(harvest=False, expire=0.0, op_ready=0.0, sweep=1.0)
        await bench.run_until(lambda: bench.sweeps_open == WIN_SWEEP, 200,
                              "sweep steps in every sweep entry")
        bench.set_knobs(harvest=False, expire=0.0, op_ready=0.0)
        bench.queue_random(WIN_COMMAND, mix=(1.0, 0.0, 0.0))
        for slot in range(16):
            bench.commands.append({"opcode": OPC_STOP, "handle": (1 << 20) | slot, "owner": 0})
        await bench.run_until(
            lambda: bench.cmd_blocked >= 8 and len(bench.waiting_starts) >= 8, 600,
            "window full of STARTs with a command refused")
        bench.set_knobs(harvest=True, expire=0.0, op_ready=0.0)
        await bench.run(40)
        bench.set_knobs(harvest=True, expire=0.0)
        await bench.run(3000)


@pyuvm.test()
class WindowFullWithExpire(OrderTest):
    """The leaf cache takes nothing, commands fill the window, and an EXPIRE
    must still be admitted. A command offered with it goes after it."""

    async def scenario(self, bench):
        bench.seed_stash(16)
        bench.queue_random(16, mix=(1.0, 0.0, 0.0))
        await bench.run(400)
        bench.set_knobs(expire=0.0)
        await bench.expire_idle()
        # Sweep steps take shared entries first. With four ports the response
        # slots run out as commands fill the window, so no command would be
        # offered into the full window otherwise.
        bench.set_knobs(op_ready=0.0, expire=0.0, harvest=False, sweep=1.0)
        await bench.run_until(lambda: bench.sweeps_open == WIN_SWEEP, 200,
                              "sweep steps in every sweep entry")
        bench.set_knobs(op_ready=0.0, expire=0.0, harvest=False)
        bench.queue_random(80, mix=(0.0, 0.5, 0.5))
        await bench.run_until(lambda: bench.cmd_blocked >= 8, 300,
                              "window full with a command refused")
        slot, gen, owner = bench.live[0]
        bench.commands.appendleft({"opcode": OPC_STOP, "handle": (gen << 20) | slot,
                                   "owner": owner})
        bench.request_expire(*bench._pick_expire())
        await bench.run(200)
        assert bench.expire_request is None and bench.expire_offer is None, \
            "EXPIRE not admitted into a full window"
        bench.set_knobs(op_ready=0.9, expire=0.0)
        await bench.run(2000)
        for _ in range(20):
            slot, gen, owner = bench.rng.choice(bench.live)
            await bench.expire_idle()
            bench.set_knobs(op_ready=0.0, expire=0.0)
            await bench.run(2)

            # command and EXPIRE offered together
            bench.commands.append({"opcode": OPC_RESTART, "handle": (gen << 20) | slot,
                                   "owner": owner})
            bench.request_expire(slot >> bench.g.d_bits, bench.rng.getrandbits(32))
            await bench.run(30)
            bench.set_knobs(op_ready=0.9, expire=0.0)
            await bench.run(60)


@pyuvm.test()
class FullHeap(OrderTest):
    """The stash runs dry with the free-count root at zero: STARTs complete
    FULL and their gate entries are retired."""

    async def scenario(self, bench):
        bench.set_knobs(full=True, harvest=False)
        bench.seed_stash(6)
        bench.queue_random(120, mix=(0.7, 0.15, 0.15))
        await bench.run(2500)


@pyuvm.test()
class SweepsAndFences(OrderTest):
    """Sweep steps, fences at the leaf and fence clears among commands on blocks
    that miss and park. Sweeps reach their limit of four while the leaf cache
    holds back, and STARTs meet fenced slots."""

    async def scenario(self, bench):
        bench.set_knobs(sweep=0.08, fence=0.004, fence_clear=0.03, hit=0.3, mshrs=2, park=0.5)
        bench.seed_stash(12)
        bench.queue_random(80, mix=(0.6, 0.2, 0.2))
        await bench.run(800)
        bench.queue_random(400)
        await bench.run(2500)
        for _ in range(6):
            bench.set_knobs(op_ready=0.0, sweep=0.5, fence=0.0, fence_clear=0.3)
            bench.queue_random(20)
            await bench.run(40)
            bench.set_knobs(sweep=0.08, fence=0.01, fence_clear=0.03, hit=0.3, mshrs=2, park=0.5)
            await bench.run(300)
        # A fenced block holds the stash head when a START arrives, because
        # the fence notice has not reached the allocator yet.
        bench.set_knobs(sweep=0.05, fence=0.0, fence_clear=0.0)
        await bench.run(200)
        block = bench.stash[0][0] >> bench.g.d_bits if bench.stash else bench.hot_blocks[0]
        bench.fence_block(block, notice=False)
        bench.queue_random(40, mix=(1.0, 0.0, 0.0))
        await bench.run(600)
        for block in sorted(bench.leaf.fenced):
            bench.fence_block(block)
        await bench.run(1)
        bench.set_knobs(fence_clear=0.0, sweep=0.0, fence=0.0)
        for block in sorted(bench.leaf.fenced):
            bench.fence_requests.append(block)
        await bench.run(200)


@pyuvm.test()
class FenceRace(OrderTest):
    """A fill error, a fence clear, a HARVEST and STARTs of one block within a
    few cycles of each other, while the stash still offers a slot of the
    block because the allocator's fence notice is on its way. No handle may
    be handed out while its slot holds a live timer or belongs to another
    START."""

    async def scenario(self, bench):
        rng = bench.rng
        bench.set_knobs(fill=(12, 60), mshrs=4, park=0.9, expire=0.01)
        bench.seed_stash(8)
        bench.queue_random(40, mix=(0.6, 0.2, 0.2))
        await bench.run(400)
        rounds = 0
        while rounds < 48:
            block = rng.choice(bench.hot_blocks)
            if block in bench.leaf.fenced or bench.fence_open or bench.fence_requests:
                await bench.run(20)
                continue
            rounds += 1
            bench.plant_slot(block)
            bench.touched.add(block)
            bench.resident.discard(block)
            clear_at = rng.randint(0, 3)
            harvest_at = clear_at + rng.randint(0, 2)
            start_at = harvest_at + rng.randint(0, 2) if rng.random() < 0.7 \
                else rng.randint(0, 6)
            bench.fence_block(block, notice=False)
            bench.fence_notice(block, rng.randint(2, 7))
            for step in range(10):
                if step == clear_at:
                    bench.fence_requests.append(block)
                if step == harvest_at:
                    bench.race_harvest(block)
                if step == start_at:
                    for _ in range(rng.randint(1, 3)):
                        bench.commands.appendleft({"opcode": OPC_START})
                await bench.step()
            bench.queue_random(rng.randint(2, 8), mix=(0.8, 0.1, 0.1))
            await bench.run(rng.randint(80, 250))


@pyuvm.test()
class ResetInTraffic(OrderTest):
    """Reset with operations in flight, then a command in the first cycle
    after reset."""

    async def scenario(self, bench):
        for _ in range(3):
            bench.seed_stash(12)
            bench.queue_random(200)
            await bench.run(bench.rng.randint(200, 900))
            await bench.reset(bench.rng.randint(1, 4))
        bench.seed_stash(12)
        bench.queue_random(200)
        await bench.run(2000)


@cocotb.test()
async def coverage_closed(dut):
    """Every cover point of the cases above was hit by this run."""
    holes = coverage_holes()
    assert not holes, "coverage holes: " + "; ".join(holes)
