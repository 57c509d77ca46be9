# ============================================================================
# watchdog.py
# Cycle watchdog for cocotb unit tests
# ============================================================================

import functools

import cocotb
from cocotb.triggers import ClockCycles


class WatchdogError(AssertionError):
    pass


async def _expire(clock, cycles, name):
    await ClockCycles(clock, cycles)
    raise WatchdogError(f"watchdog: {name} still running after {cycles} cycles")


def start(clock, cycles, name):
    """Background task that fails the running test after the given number
    of cycles. The test ends it with cancel() or by ending."""
    return cocotb.start_soon(_expire(clock, cycles, name))


def test(cycles, clock="clk", **options):
    """cocotb.test whose test fails once its clock has run the given number
    of cycles, whatever the design does."""

    def wrap(function):
        @functools.wraps(function)
        async def guarded(dut):
            watch = start(getattr(dut, clock), cycles, function.__name__)
            try:
                await function(dut)
            finally:
                watch.cancel()

        return cocotb.test(**options)(guarded)

    return wrap
