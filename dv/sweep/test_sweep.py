# ============================================================================
# test_sweep.py
# Flush and rebuild walk tests
# ============================================================================

import cocotb

from sweep_bench import OP_SWEEP, WIN_SWEEP, SweepBench, check_walk
import watchdog

WATCHDOG_CYCLES = 1_000_000


async def started(dut, seed):
    bench = SweepBench(dut, seed=seed)
    await bench.start()
    await bench.cycles(2)
    return bench


def random_rates(bench):
    bench.read_ready_rate = 0.7
    bench.read_latency = (1, 6)
    bench.op_ready_rate = 0.6
    bench.op_latency = (1, 30)
    bench.drain_ready_rate = 0.5
    bench.drain_latency = (1, 40)


def owners_of(bench, count):
    return bench.rng.sample(range(bench.geometry.owners), min(count, bench.geometry.owners))


def density(bench, most=1500):
    """A share of used blocks that keeps the largest geometry quick and gives
    the smallest one several blocks."""
    blocks = bench.geometry.blocks
    return max(min(0.3, most / blocks), min(1.0, 8 / blocks))


# ----------------------------------------------------------------------------
# Walks
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_walk_flush(dut):
    """A flush walks every used block once under back-pressure, releases what
    it freed, drains after the last done and reports the fenced count."""
    bench = await started(dut, seed=11)
    random_rates(bench)
    owners = owners_of(bench, 3)
    bench.heap.fill(bench.rng, density(bench), owners, fenced_share=0.05)
    owner = owners[0]
    bench.heap.arm_one(bench.rng, owner)
    bench.owner_busy_until[owner] = bench.cycle + 30
    log = await bench.walk(owner, flush=True)
    check_walk(bench, log)
    assert any(freed for _, _, freed, _ in log["dones"]) or not bench.heap.used, "nothing freed"
    left = [block for (block, o) in bench.heap.armed if o == owner and block not in bench.heap.fenced]
    assert not left, f"owner entries left after the flush in blocks {left[:8]}"

    # a second flush finds nothing of the owner and releases nothing
    log = await bench.walk(owner, flush=True)
    check_walk(bench, log)
    assert not log["releases"], "second flush released quota"


@watchdog.test(WATCHDOG_CYCLES)
async def test_walk_rebuild(dut):
    """A rebuild walks the same blocks with OP_REBUILD, frees nothing and asks
    for no drain."""
    bench = await started(dut, seed=12)
    random_rates(bench)
    owners = owners_of(bench, 4)
    bench.heap.fill(bench.rng, density(bench), owners, fenced_share=0.05)
    armed = dict(bench.heap.armed)
    owner = owners[1 % len(owners)]
    bench.owner_busy_until[owner] = 10 ** 9
    log = await bench.walk(owner, flush=False)
    check_walk(bench, log)
    assert bench.heap.armed == armed, "rebuild changed entries"
    assert not log["releases"] and not log["drain_valid"]


@watchdog.test(WATCHDOG_CYCLES)
async def test_walk_waits_for_commands(dut):
    """A flush issues nothing while the owner has a command in flight, whatever
    the other owners do, and starts soon after."""
    bench = await started(dut, seed=13)
    random_rates(bench)
    bench.other_busy_rate = 1.0
    owners = owners_of(bench, 2)
    bench.heap.fill(bench.rng, density(bench), owners)
    owner = owners[0]
    bench.owner_busy_until[owner] = bench.cycle + 300
    log = await bench.walk(owner, flush=True)
    check_walk(bench, log)
    first = min(cycle for cycle, _ in log["reads"])
    assert log["quiet"] < first <= log["quiet"] + 4, \
        f"first read at {first}, owner quiet from {log['quiet']}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_walk_empty_heap(dut):
    """With no used block, a flush goes straight to the drain and a rebuild
    ends at once."""
    bench = await started(dut, seed=14)
    random_rates(bench)
    owner = bench.geometry.owners - 1
    log = await bench.walk(owner, flush=True)
    check_walk(bench, log)
    assert not log["ops"]
    assert len(log["reads"]) == bench.geometry.rows, "not every row was read"
    log = await bench.walk(owner, flush=False)
    check_walk(bench, log)
    assert not log["ops"]


@watchdog.test(WATCHDOG_CYCLES)
async def test_walk_full_heap(dut):
    """Every block used and full of one owner's timers, with a window that
    never refuses, so the unit alone must keep WIN_SWEEP operations."""
    bench = await started(dut, seed=15)
    bench.window_limit = False
    bench.op_latency = (1, 8)
    owner = 0
    bench.heap.fill_all(owner, bench.geometry.d)
    log = await bench.walk(owner, flush=True)
    check_walk(bench, log)
    assert all(freed == bench.geometry.d for _, _, freed, _ in log["dones"])
    assert len(log["ops"]) == bench.geometry.blocks


@watchdog.test(WATCHDOG_CYCLES)
async def test_walk_back_to_back(dut):
    """Walks of several owners, each started in the first cycle after busy
    clears, alternate flush and rebuild."""
    bench = await started(dut, seed=16)
    random_rates(bench)
    owners = owners_of(bench, 4)
    bench.heap.fill(bench.rng, density(bench, most=300), owners, fenced_share=0.1)
    logs = [bench.request(owner, flush=index % 2 == 0) for index, owner in enumerate(owners * 2)]
    for log in logs:
        await bench.wait(log)
    for previous, log in zip(logs, logs[1:]):
        check_walk(bench, log)
        assert log["start"] == previous["end"], \
            f"walk started at {log['start']}, busy cleared at {previous['end']}"
    check_walk(bench, logs[0])


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_mid_walk(dut):
    """A reset in every phase of a walk returns to idle with the status
    cleared, and a walk asked in the first cycle after it runs normally."""
    bench = await started(dut, seed=17)
    random_rates(bench)
    owners = owners_of(bench, 3)
    bench.heap.fill(bench.rng, density(bench, most=200), owners, fenced_share=0.05)
    phases = ("quiet", "reads", "ops", "window", "drain", "settle")
    for round_, phase in enumerate(phases * 2):
        owner = owners[round_ % len(owners)]
        flush = phase in ("quiet", "drain", "settle") or round_ % 2 == 0
        bench.owner_busy_until[owner] = bench.cycle + (40 if phase == "quiet" else 0)
        bench.drain_latency = (30, 30) if phase == "drain" else (1, 3)
        log = bench.request(owner, flush)
        for _ in range(100000):
            await bench.cycles(1)
            if log["end"] is not None:
                break
            if log["start"] is None:
                continue
            if phase == "quiet" and bench.cycle > log["start"] + 10:
                break
            if phase == "reads" and log["reads"]:
                break
            if phase == "ops" and len(log["ops"]) >= min(3, len(log["used"])):
                break
            if phase == "window" and bench.in_flight and log["dones"]:
                break
            if phase == "drain" and log["drain_taken"]:
                break
            if phase == "settle" and log["drain_done"] is not None:
                break
        assert log["end"] is None, f"phase {phase}: walk ended before the reset"
        bench.reset(cycles=2 + round_ % 3)
        after = bench.request(owners[(round_ + 1) % len(owners)], flush=round_ % 2 == 1)
        await bench.wait(after)
        assert log["reset"] is not None, "reset not seen by the bench"
        assert after["start"] == log["reset"] + 2 + round_ % 3, \
            f"phase {phase}: walk after the reset started at {after['start']}"
        assert after["fenced_before"] == 0, "fenced count survived the reset"
        check_walk(bench, after)
    assert not bench.errors, "\n".join(bench.errors[:10])


# ----------------------------------------------------------------------------
# Measurement
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_measure_full_heap(dut):
    """Cycles of a walk over a full heap with the window answering after a
    fixed latency, the allocator after 2 cycles and the drain after 1."""
    bench = await started(dut, seed=18)
    geometry = bench.geometry
    bench.read_latency = (2, 2)
    bench.drain_latency = (1, 1)
    owner = 1 % geometry.owners
    lines = []
    for latency in (1, 4, 8, 16, 32):
        bench.op_latency = (latency, latency)
        for flush in (False, True):
            bench.heap.fill_all(owner, geometry.d)
            log = await bench.walk(owner, flush)
            check_walk(bench, log)
            cycles = log["end"] - log["start"]
            ops = len(log["ops"])
            assert ops == geometry.blocks
            # the window limit allows WIN_SWEEP operations per latency, and
            # the issue port one a cycle
            floor = geometry.blocks * max(1, latency / WIN_SWEEP)
            lines.append(f"{'flush' if flush else 'rebuild':8s} window latency {latency:3d}: "
                         f"{cycles:6d} cycles, {cycles / ops:5.2f} per block, "
                         f"{cycles / floor:4.2f} times the window limit")
            assert cycles <= 1.5 * floor + 100, f"walk took {cycles} cycles against {floor}"
            assert all(kind == (OP_SWEEP if flush else 6) for _, kind, _, _ in log["ops"])
    dut._log.info(f"full heap walk at {geometry}:\n" + "\n".join(lines))


# ----------------------------------------------------------------------------
# Drain ended in the cycle it is taken
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_walk_drain_done_at_take(dut):
    """The event queue answers a drain with done in the cycle it takes it, on
    an empty heap and on a used one, and each flush settles as after a later
    done."""
    bench = await started(dut, seed=19)
    random_rates(bench)
    bench.drain_latency = (0, 0)
    owners = owners_of(bench, 2)
    owner = owners[0]
    log = await bench.walk(owner, flush=True)
    check_walk(bench, log)
    assert log["drain_done"] == log["drain_taken"][0], "drain did not end at its take"

    bench.heap.fill(bench.rng, density(bench, most=100), owners, fenced_share=0.1)
    for _ in range(3):
        log = await bench.walk(owner, flush=True)
        check_walk(bench, log)
        assert log["drain_done"] == log["drain_taken"][0], "drain did not end at its take"
    assert not bench.errors, "\n".join(bench.errors[:10])
