# ============================================================================
# test_level_random.py
# Model-based random tests of one heap level
# ============================================================================

import cocotb
import pyuvm
from pyuvm import uvm_test

from level_env import LevelEnv, coverage_holes
from level_ref import LevelGeometry
import watchdog


def knobs(bench, **changes):
    g = bench.g
    hot = sorted({bench.rng.randrange(g.rows) for _ in range(6)} | {0, g.rows - 1})
    base = {
        "rows": hot,
        "same_entry": 0.2,
        "same_row": 0.35,
        "winner": 0.15,
        "invalid": 0.12,
        "pop": 0.1,
        "gate": 0.1,
        "gap": 0.0,
        "now_steps": [0, 1, 1, 3],
    }
    base.update(changes)
    return base


class LevelTest(uvm_test):
    """Runs one scenario on a fresh level and ends with the quiescence check."""

    messages = 1500
    now_start = (1 << 32) - 500

    def build_phase(self):
        self.env = LevelEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        bench = self.env.bench
        bench.limit = 200_000
        bench.now = self.now_start
        await bench.start()
        watchdog.start(bench.dut.clk, bench.limit, type(self).__name__)
        bench.dut._log.info("%s, seed %d", bench.g, cocotb.RANDOM_SEED)
        await self.scenario(bench)
        rows = await bench.check_quiescent()
        bench.dut._log.info("%d messages in, %d forwarded, %d rows checked at rest",
                            bench.sent, bench.forwarded, rows)
        assert bench.forwarded > 0, "nothing was forwarded"
        self.drop_objection()

    async def scenario(self, bench):
        raise NotImplementedError


@pyuvm.test()
class SustainedStream(LevelTest):
    """One message per cycle to a few hot rows, now advancing across its wrap."""

    async def scenario(self, bench):
        await bench.traffic(self.messages, knobs(bench))


@pyuvm.test()
class StreamWithGaps(LevelTest):
    """Random gaps, wide row spread and large steps of now, which crosses
    2^31, where a compare of raw deadlines as signed numbers would flip."""

    now_start = (1 << 31) - 20000

    async def scenario(self, bench):
        g = bench.g
        rows = sorted({bench.rng.randrange(g.rows) for _ in range(24)})
        await bench.traffic(self.messages, knobs(bench, rows=rows, gap=0.4, same_row=0.2,
                                                 now_steps=[0, 1, 7, 1 << 12]))


@pyuvm.test()
class BackToBackOneRow(LevelTest):
    """Bursts on one row and one entry, with the winner rewritten often so
    that the stored row minimum must follow every message."""

    async def scenario(self, bench):
        for _ in range(12):
            row = bench.rng.randrange(bench.g.rows)
            await bench.traffic(80, knobs(bench, rows=[row], same_entry=0.45, same_row=0.55,
                                          winner=0.35, invalid=0.2))
            await bench.traffic(20, knobs(bench, rows=[row], same_entry=1.0, winner=0.5))


@pyuvm.test()
class MarkersOnly(LevelTest):
    """Dense pop and gate markers, most of them on messages that change nothing."""

    now_start = (1 << 31) - 1000

    async def scenario(self, bench):
        await bench.traffic(self.messages, knobs(bench, pop=0.6, gate=0.6, same_entry=0.5,
                                                 gap=0.2))


@pyuvm.test()
class ResetInTraffic(LevelTest):
    """Reset while messages are in flight, then traffic from the first cycle
    that shows init_done."""

    async def scenario(self, bench):
        for _ in range(4):
            await bench.traffic(bench.rng.randint(30, 300), knobs(bench))
            await bench.reset(bench.rng.randint(1, 4))
        await bench.traffic(400, knobs(bench))


@pyuvm.test()
class HideAndRestore(LevelTest):
    """Row winners made not valid by parked EXPIREs and given back with
    their pop markers, mixed with ordinary traffic on a few rows."""

    async def scenario(self, bench):
        await bench.traffic(self.messages, knobs(bench, hide=0.2, restore=0.25, same_row=0.2))
        await bench.traffic(200, knobs(bench, hide=0.0, restore=1.0))


@cocotb.test()
async def coverage_closed(dut):
    """Every cover point of the cases above was hit by this run."""
    holes = coverage_holes(LevelGeometry.from_ports(dut).rows)
    assert not holes, "coverage holes: " + "; ".join(holes)
