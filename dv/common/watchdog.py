# ============================================================================
# watchdog.py
# Cycle watchdog for cocotb unit tests
# ============================================================================

import functools
import os

import cocotb
from cocotb.triggers import ClockCycles

# With UTM_STOP_AT_FAIL set (mutant runs), every case after the first
# failure fails at once without running, so a killed mutant costs no more
# simulation than its first failing case.
STOP_AT_FAIL = bool(os.environ.get("UTM_STOP_AT_FAIL"))
failed_cases = []


class WatchdogError(AssertionError):
    pass


class NotRunError(AssertionError):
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
            if STOP_AT_FAIL and failed_cases:
                raise NotRunError(f"not run: {failed_cases[0]} failed first")
            watch = start(getattr(dut, clock), cycles, function.__name__)
            try:
                await function(dut)
            except BaseException:
                failed_cases.append(function.__name__)
                raise
            finally:
                watch.cancel()

        return cocotb.test(**options)(guarded)

    return wrap
