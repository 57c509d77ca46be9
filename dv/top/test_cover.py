# ============================================================================
# test_cover.py
# Top-level cases for corner bins the other tests miss
# ============================================================================

import pyuvm
from cocotb.triggers import RisingEdge

from axi_memory import OKAY
from bench import RING_REGION, RING_SPAN
from env import UtmTest
from utm_model import formats as fmt

PRESCALE = 64
DURATION = 6
ROUNDS = 8
EARLY = 3 * PRESCALE // 2


@pyuvm.test()
class RootMatchOutcomes(UtmTest):
    """STOP just after a timer's event, RESTART just before a deadline."""

    watchdog_cycles = 200_000

    async def body(self, bench):
        await bench.bring_up(prescale=PRESCALE, owners=[0], quota=64, ring_log2=6)
        geo = bench.geo
        for round_number in range(ROUNDS):
            port = round_number % geo.ports

            # The event is written, so the STOP must find a free slot.
            rsp = await bench.expect(port, fmt.START, fmt.OK, 0, 0, DURATION, round_number)
            timer = bench.model.timers[rsp.handle]
            due = bench.time.cycle_reaching(timer.dl_hi)
            while timer.state == "live":
                bench.check(bench.cycle < due + 8 * PRESCALE, "timer did not fire")
                await RisingEdge(bench.dut.clk)
            bench.check(bench.cycle <= due + 2 * PRESCALE,
                        f"event written {bench.cycle - due} cycles after the tick, "
                        "too late for a STOP within two ticks")
            await bench.expect(port, fmt.STOP, fmt.STALE, 0, rsp.handle)
            await bench.quiesce()

            # The tick is known to within a prescale period, so the RESTART
            # goes out one and a half ticks before the latest cycle of the
            # earliest tick the timer can fall due on, and must win.
            rsp = await bench.expect(port, fmt.START, fmt.OK, 0, 0, DURATION, round_number)
            timer = bench.model.timers[rsp.handle]
            due = bench.time.cycle_reaching(timer.dl_lo)
            while bench.cycle < due - EARLY:
                await RisingEdge(bench.dut.clk)
            await bench.expect(port, fmt.RESTART, fmt.OK, 0, rsp.handle, DURATION)
            await bench.quiesce()


@pyuvm.test()
class FirstTimerRestart(UtmTest):
    """RESTART of the first timer after enable, one and a half ticks early."""

    watchdog_cycles = 100_000

    async def body(self, bench):
        await bench.bring_up(prescale=PRESCALE, owners=[0], quota=64, ring_log2=6)
        rsp = await bench.expect(0, fmt.START, fmt.OK, 0, 0, DURATION, 0)
        timer = bench.model.timers[rsp.handle]

        # This START waits at ingress for the first harvested slots, and its
        # deadline may be fixed anywhere in that wait, so the RESTART is
        # timed from the earliest deadline the model allows.
        bench.log.info("first timer: deadline %d to %d", timer.dl_lo, timer.dl_hi)
        due = bench.time.cycle_reaching(timer.dl_lo)
        while bench.cycle < due - EARLY:
            await RisingEdge(bench.dut.clk)
        await bench.expect(0, fmt.RESTART, fmt.OK, 0, rsp.handle, DURATION)
        await bench.quiesce()


# ----------------------------------------------------------------------------
# Events behind held write responses
# ----------------------------------------------------------------------------

LATE_TIMERS = 48
LATE_STALL = 4_500
LATE_BIN = 4_096


@pyuvm.test()
class LateEventWrites(UtmTest):
    """Event write responses held for 4,500 cycles, so that later events of
    one tick queue behind the open writes and leave over 4,096 cycles late."""

    watchdog_cycles = 200_000

    async def body(self, bench):
        await bench.bring_up(prescale=16, owners=[0], quota=64, ring_log2=8)

        # The memory may answer within any L, and the lateness bound of the
        # interface specification grows by 4L. The model takes L from the
        # longest answer seen.
        ring = RING_REGION
        stall = bench.memory.inject("write", resp=OKAY, low=ring, high=ring + RING_SPAN,
                                    count=LATE_TIMERS, delay=LATE_STALL)

        # every timer falls due on one tick
        await bench.set_prescale(0)
        timers = []
        for number in range(LATE_TIMERS):
            rsp = await bench.expect(number % bench.geo.ports, fmt.START, fmt.OK, 0, 0, 8, number)
            timers.append(bench.model.timers[rsp.handle])
        await bench.set_prescale(16)

        start = bench.cycle
        while any(timer.state == "live" for timer in timers):
            bench.check(bench.cycle - start < 100_000, "timers did not fire")
            await bench.cycles(32)
            await bench.consume_all()
        bench.check(len(stall.hits) > 0, "no event write response was held")
        latest = max(bench.model.lateness)
        bench.log.info("LateEventWrites: %d writes held, latest event %d cycles late",
                       len(stall.hits), latest)
        bench.check(latest >= LATE_BIN, f"latest event only {latest} cycles late")
        bench.memory.clear_errors()
        await bench.quiesce()
