# ============================================================================
# test_lcache_random.py
# Model-based random tests of the leaf cache
# ============================================================================

import cocotb
import pyuvm
from pyuvm import uvm_test

from lcache_env import LcacheEnv, coverage_holes, sample_case
from lcache_ref import OP_EXPIRE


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
        bench.dut._log.info("%s, %d hot blocks", bench.g, len(bench.hot))
        await self.scenario(bench)
        await bench.drain()
        self.drop_objection()

    async def scenario(self, bench):
        raise NotImplementedError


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
class MshrsFull(LcacheTest):
    """Misses on many blocks with slow memory fill the shared MSHRs; an
    EXPIRE on another missing block must still park on a held one."""

    async def scenario(self, bench):
        bench.set_knobs(read_latency=(400, 500), issue=1.0)
        blocks = [b for b in range(bench.g.blocks) if b not in bench.hot][:20]
        for block in blocks[:16]:
            bench.random_op(block)
        await bench.run(150)
        bench.add(OP_EXPIRE, blocks[16], deadline=7)
        expire = bench.queues[blocks[16]][-1]
        for _ in range(300):
            await bench.step()
            if expire["state"] not in ("waiting", "inflight"):
                break
        assert expire["state"] in ("parked", "notified"), \
            f"EXPIRE with the shared MSHRs full was answered {expire['state']}, not parked"
        sample_case("mshrs_full")
        sample_case("expire_on_held_mshr")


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


@cocotb.test()
async def coverage_closed(dut):
    """Every cover point of the cases above was hit by this run."""
    holes = coverage_holes()
    assert not holes, "coverage holes: " + "; ".join(holes)
