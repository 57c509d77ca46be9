# ============================================================================
# env.py
# pyuvm environment and base test of the top-level bench
# ============================================================================

import logging
import os

import cocotb
from pyuvm import uvm_env, uvm_test

from bench import Bench
import utm_coverage


class UtmEnv(uvm_env):
    """Holds the bench; its agents are the drivers and monitors inside it."""

    def build_phase(self):
        self.bench = None

    def make_bench(self, **settings):
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.bench = Bench(cocotb.top, seed=seed, **settings)
        return self.bench


class UtmTest(uvm_test):
    """Base of every top-level test: bench, watchdog and final checks."""

    # memory and watchdog settings, overridden per test
    read_latency = 200
    write_latency = 200
    reads_in_flight = 16
    watchdog_cycles = 400_000

    def build_phase(self):
        self.env = UtmEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        bench = self.env.make_bench(read_latency=self.read_latency,
                                    write_latency=self.write_latency,
                                    reads_in_flight=self.reads_in_flight)
        self.bench = bench
        bench.log = logging.getLogger(f"cocotb.{type(self).__name__}")
        bench.watchdog(self.watchdog_cycles)
        try:
            await self.body(bench)
            bench.finish()
        finally:
            utm_coverage.report(bench.log)
            self.drop_objection()

    async def body(self, bench):
        raise NotImplementedError
