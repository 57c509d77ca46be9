# ============================================================================
# test_root.py
# Directed tests of the root, time base and pop gate
# ============================================================================

import random

from root_bench import GATE_ENTRIES, LEAD_RESET, TIME_MASK, HeapDriver, RootBench, key
import watchdog

WATCHDOG_CYCLES = 200_000


async def bench_for(dut, prescaler=0):
    bench = RootBench(dut)
    await bench.start(prescaler)
    return bench


async def trace_time(bench, cycles):
    """(now, tick) seen in each of the next cycles."""
    seen = []
    for _ in range(cycles):
        await bench.step()
        seen.append((int(bench.dut.now.value), int(bench.dut.tick.value)))
    return seen


def check_ticks(seen, period):
    for (now_a, _), (now_b, tick_b) in zip(seen, seen[1:]):
        assert now_b == (now_a + tick_b) & TIME_MASK, f"now {now_a} -> {now_b} with tick {tick_b}"
    ticks = [i for i, (_, t) in enumerate(seen) if t]
    if period == 0:
        assert not ticks, "tick with the prescaler at 0"
    else:
        assert len(ticks) >= 2, "too few ticks"
        gaps = {b - a for a, b in zip(ticks, ticks[1:])}
        assert gaps == {period}, f"tick spacing {gaps}, expected {period}"


async def set_now(bench, value):
    """Write the time base while the root is idle, with the prescaler at 0."""
    bench.set_prescaler(0)
    await bench.step()
    await bench.step(now_write=value)
    await bench.step()
    assert int(bench.dut.now.value) == value


async def wait_tick(bench, limit=100):
    for _ in range(limit):
        await bench.step()
        if int(bench.dut.tick.value):
            return
    raise AssertionError("no tick")


# ----------------------------------------------------------------------------
# Time base
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_prescaler(dut):
    """A tick every N cycles, none at 0, and now steps with every tick."""
    bench = await bench_for(dut, prescaler=0)
    check_ticks(await trace_time(bench, 40), 0)
    assert int(dut.now.value) == 0

    for period in (1, 2, 5, 13, 0, 3):
        bench.set_prescaler(period)
        await bench.idle(period + 2)
        check_ticks(await trace_time(bench, 6 * max(period, 1) + 4), period)


@watchdog.test(WATCHDOG_CYCLES)
async def test_prescaler_restart(dut):
    """A new prescaler value restarts the count towards the next tick."""
    bench = await bench_for(dut, prescaler=9)
    for period, wait in ((7, 4), (3, 8), (20, 13), (5, 1)):
        await bench.idle(wait)
        bench.set_prescaler(period)
        seen = await trace_time(bench, 3 * period + 3)
        first = next(i for i, (_, t) in enumerate(seen) if t)
        assert period - 1 <= first <= period + 1, f"first tick {first} cycles after N={period}"
        check_ticks(seen, period)


@watchdog.test(WATCHDOG_CYCLES)
async def test_time_wrap(dut):
    """now wraps from 2^32-1 to 0 on a tick."""
    bench = await bench_for(dut)
    await set_now(bench, 0xFFFFFFF9)
    bench.set_prescaler(1)
    seen = await trace_time(bench, 20)
    check_ticks(seen, 1)
    assert any(n == 0 for n, _ in seen) and seen[-1][0] < 0x20


@watchdog.test(WATCHDOG_CYCLES)
async def test_now_write(dut):
    """A write sets now at once, hides a tick of the same cycle and restarts
    the count: the value shows for N cycles, then a tick every N."""
    bench = await bench_for(dut, prescaler=5)
    values = (0x12345678, 0xFFFFFFFF, 0, 0x80000000, 0x7FFFFFFF)
    for phase, value in enumerate(values):
        await wait_tick(bench)
        await bench.idle(phase)
        await bench.step(now_write=value)
        seen = await trace_time(bench, 17)
        want = [((value + i // 5) & TIME_MASK, int(i > 0 and i % 5 == 0)) for i in range(17)]
        assert seen == want, f"write {value:#x} at phase {phase}: {seen}"

    # with the prescaler at 0 the written value holds
    bench.set_prescaler(0)
    await bench.idle(3)
    await bench.step(now_write=0xFFFFFF00)
    seen = await trace_time(bench, 20)
    assert seen == [(0xFFFFFF00, 0)] * 20, f"held time base {seen}"

    # back to back writes, the last one wins
    bench.set_prescaler(1)
    await bench.step(now_write=0x100)
    await bench.step(now_write=0x200)
    seen = await trace_time(bench, 4)
    assert seen == [(0x200, 0), (0x201, 1), (0x202, 1), (0x203, 1)], f"{seen}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_idle_flag(dut):
    """The idle flag drops for a valid root, a gate entry or a pop in flight."""
    bench = await bench_for(dut, prescaler=1)
    await bench.idle(2)
    assert int(dut.root_csr_idle.value)
    entry = await bench.step(insert=int(dut.now.value) + 50)
    await bench.idle(4)
    assert not int(dut.root_csr_idle.value)
    await bench.step(retire=entry)
    await bench.idle(2)
    assert int(dut.root_csr_idle.value)

    # a root that fires, then a marker that empties the heap
    await bench.step(upd=bench.root_update(int(dut.now.value) + 4, block=7))
    await bench.idle(12)
    assert bench.requests and not int(dut.root_csr_idle.value)
    await bench.pop_marker(**bench.root_update(0, block=0, valid=0))
    await bench.idle(3)
    assert int(dut.root_csr_idle.value)


# ----------------------------------------------------------------------------
# Due compare and pop protocol
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_due_across_wrap(dut):
    """A deadline just past the wrap is not due before now reaches it."""
    bench = await bench_for(dut)
    await set_now(bench, 0xFFFFFFF0)
    await bench.step(upd=bench.root_update(0x00000004, block=3, offset=1))
    bench.set_prescaler(2)
    for _ in range(80):
        await bench.step()
        if bench.requests:
            break
    assert bench.requests, "no EXPIRE after the deadline"
    now = int(dut.now.value)
    assert 4 <= now < 0x10, f"EXPIRE at now {now:#x}"
    assert bench.requests[0][1] == (bench.block(3), 4)

    # an overdue root across the wrap fires at once
    await bench.idle(2)
    await bench.pop_marker(**bench.root_update(0xFFFFFFFE, block=5))
    await bench.idle(8)
    assert len(bench.requests) == 2 and bench.requests[1][1] == (bench.block(5), 0xFFFFFFFE)


@watchdog.test(WATCHDOG_CYCLES)
async def test_wrap_after_write(dut):
    """After a write of 0xFFFFFF00, a root past the wrap waits for its
    deadline, and gate entries on either side of the wrap hold it."""
    bench = await bench_for(dut, prescaler=1)
    await bench.idle(3)
    await bench.step(now_write=0xFFFFFF00)
    await bench.step(upd=bench.root_update(0x00000010, block=3, offset=2))
    fired = None
    for _ in range(400):
        await bench.step()
        if bench.requests:
            fired = int(dut.now.value)
            break
    assert len(bench.requests) == 1 and bench.requests[0][1] == (bench.block(3), 0x10)
    assert 0x10 <= fired <= 0x14, f"EXPIRE at now {fired:#x}"
    await bench.pop_marker(**bench.root_update(0, block=0, valid=0))
    await bench.idle(3)

    # the same again, with inserts before the wrap, after it and after the root
    await bench.step(now_write=0xFFFFFF00)
    await bench.step(upd=bench.root_update(0x00000010, block=4))
    before = await bench.step(insert=0xFFFFFFF0)
    after = await bench.step(insert=0x00000008)
    late = await bench.step(insert=0x00000020)
    for _ in range(400):
        await bench.step()
        if int(dut.now.value) == 0x18:
            break
    assert int(dut.now.value) == 0x18, "time base did not reach 0x18"
    assert len(bench.requests) == 1, "pop across the wrap while the gate held earlier inserts"
    await bench.step(upd=dict(gate=1, gate_id=after))
    await bench.idle(10)
    assert len(bench.requests) == 1, "pop while an insert before the wrap was held"
    await bench.step(retire=before)
    await bench.idle(8)
    assert len(bench.requests) == 2 and bench.requests[1][1] == (bench.block(4), 0x10)
    await bench.pop_marker(gate=1, gate_id=late)
    assert not bench.model.gate


@watchdog.test(WATCHDOG_CYCLES)
async def test_pop_marker_protocol(dut):
    """No second EXPIRE before the marker, and the next one after it."""
    bench = await bench_for(dut, prescaler=1)
    await bench.step(upd=bench.root_update(40, block=9, offset=2))

    # request held stable under back-pressure
    await bench.idle(60, ready=0)
    assert len(bench.requests) == 1 and bench.requests[0][1] == (bench.block(9), 40)
    assert int(dut.root_order_expire_valid.value)
    await bench.idle(3, ready=1)
    assert bench.accepted

    # root still due, but the marker has not returned
    await bench.idle(50)
    assert len(bench.requests) == 1

    # a marker alone: the same root is popped again
    await bench.pop_marker()
    await bench.idle(8)
    assert len(bench.requests) == 2 and bench.requests[1][1] == (bench.block(9), 40)

    # a marker with the next minimum, then one that empties the heap
    await bench.pop_marker(**bench.root_update(45, block=2))
    await bench.idle(8)
    assert len(bench.requests) == 3 and bench.requests[2][1] == (bench.block(2), 45)
    await bench.pop_marker(**bench.root_update(0, block=0, valid=0))
    await bench.idle(20)
    assert len(bench.requests) == 3

    # a later root becomes due on its own
    await bench.step(upd=bench.root_update(int(dut.now.value) + 30, block=1))
    await bench.idle(40)
    assert len(bench.requests) == 4


# ----------------------------------------------------------------------------
# Pop gate (R1)
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_gate_retire(dut):
    """Inserts earlier than the root hold the pop until each is retired, by
    marker or by the window, and the root then fires."""
    bench = await bench_for(dut, prescaler=1)
    now = int(dut.now.value)
    await bench.step(upd=bench.root_update(now + 30, block=6))

    # a failed START, a merged RESTART and a slow insert, all earlier
    failed = await bench.step(insert=now + 10)
    merged = await bench.step(insert=now + 12)
    slow = await bench.step(insert=now + 15)
    late = await bench.step(insert=now + 500)
    await bench.idle(60)
    assert not bench.requests, "pop while the gate holds earlier inserts"

    await bench.step(retire=failed)
    await bench.idle(10)
    assert not bench.requests

    # the window and a marker retire in the same cycle
    await bench.step(retire=merged, upd=dict(gate=1, gate_id=slow))
    await bench.idle(8)
    assert len(bench.requests) == 1 and bench.requests[0][1] == (bench.block(6), now + 30)

    # the late insert never held anything
    await bench.pop_marker(gate=1, gate_id=late)
    assert not bench.model.gate


@watchdog.test(WATCHDOG_CYCLES)
async def test_gate_equal_and_later(dut):
    """An insert equal to the root deadline does not hold it."""
    bench = await bench_for(dut, prescaler=2)
    now = int(dut.now.value)
    await bench.step(upd=bench.root_update(now + 10, block=4))
    same = await bench.step(insert=now + 10)
    await bench.idle(40)
    assert len(bench.requests) == 1
    await bench.pop_marker(gate=1, gate_id=same)
    await bench.idle(6)
    assert len(bench.requests) == 2


@watchdog.test(WATCHDOG_CYCLES)
async def test_gate_full(dut):
    """All entries taken: no offer until one is retired."""
    bench = await bench_for(dut)
    taken = []
    for i in range(GATE_ENTRIES):
        taken.append(await bench.step(insert=1000 + i))
    assert sorted(taken) == list(range(GATE_ENTRIES))
    await bench.idle(3)
    assert not int(dut.root_ingress_gate_ready.value)
    victim = taken[17]
    await bench.step(retire=victim)
    await bench.step()
    assert int(dut.root_ingress_gate_id.value) == victim
    again = await bench.step(insert=5)
    assert again == victim
    for entry in taken:
        await bench.step(retire=entry)
    await bench.idle(2)


# ----------------------------------------------------------------------------
# Reset and random traffic
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_mid_operation(dut):
    """Reset with a pop outstanding and the gate in use clears everything."""
    bench = await bench_for(dut, prescaler=1)
    now = int(dut.now.value)
    await bench.step(upd=bench.root_update(now + 20, block=3))
    for i in range(10):
        await bench.step(insert=now + 200 + i)
    await bench.idle(30)
    assert bench.requests

    await bench.reset(cycles=3)
    await bench.step()
    assert int(dut.root_ingress_gate_ready.value)
    assert int(dut.now.value) <= 2
    assert not int(dut.root_order_expire_valid.value)

    # traffic in the first cycle after reset
    bench.requests.clear()
    now = int(dut.now.value)
    await bench.step(upd=bench.root_update(now + 6, block=8), insert=now + 2)
    await bench.idle(30)
    assert not bench.requests, "pop while an earlier insert is held"
    await bench.step(retire=0)
    await bench.idle(8)
    assert bench.requests and bench.requests[0][1] == (bench.block(8), now + 6)


@watchdog.test(WATCHDOG_CYCLES)
async def test_random_traffic(dut):
    """Random root changes, inserts, retirements, markers and writes of now
    against the model."""
    bench = await bench_for(dut, prescaler=1)
    blocks = 1 << bench.block_bits
    marker_at = None
    writes = 0
    quiet = False
    for _ in range(4000):
        now = int(dut.now.value)
        kwargs = {}
        roll = random.random()
        if bench.taken and marker_at is None:
            marker_at = bench.cycle + random.randrange(2, 30)
        # idle after a cycle that drove nothing stays idle
        if quiet and bench.write_allowed and random.random() < 0.3:
            value = random.choice([random.getrandbits(32), 0xFFFFFF00 + random.randrange(256)])
            await bench.step(now_write=value)
            writes += 1
            continue
        if marker_at is not None and bench.cycle >= marker_at:
            fields = dict(pop=1)
            if random.random() < 0.3:
                fields.update(bench.root_update(0, block=0, valid=0))
            elif random.random() < 0.7:
                fields.update(bench.root_update(now + random.randrange(-5, 60),
                                                block=random.randrange(blocks)))
            kwargs["upd"] = fields
            marker_at = None
        elif roll < 0.08:
            kwargs["upd"] = bench.root_update(now + random.randrange(-3, 80),
                                              block=random.randrange(blocks))
        if roll > 0.85 and len(bench.model.gate) < GATE_ENTRIES - 2:
            kwargs["insert"] = now + random.randrange(0, 90)
        if bench.model.gate and random.random() < len(bench.model.gate) / 8:
            entry = random.choice(list(bench.model.gate))
            if random.random() < 0.5:
                kwargs["retire"] = entry
            elif "upd" not in kwargs:
                kwargs["upd"] = dict(gate=1, gate_id=entry)
            else:
                kwargs["upd"].update(gate=1, gate_id=entry)
        quiet = not kwargs
        kwargs["ready"] = int(random.random() < 0.7)
        await bench.step(**kwargs)
    dut._log.info("%d EXPIREs, %d writes of now", len(bench.requests), writes)
    assert len(bench.requests) > 20 and writes > 10


# ----------------------------------------------------------------------------
# Prefetch walk
# ----------------------------------------------------------------------------


async def prefetch_round(bench, minima, now, cycles):
    """Serve the heap for some cycles and return the prefetches seen."""
    bench.heap.set_blocks(minima, now)
    first = len(bench.prefetches)
    await bench.idle(cycles)
    return [block for _, block in bench.prefetches[first:]]


async def lead_bench(dut, prescaler, now=1000, lead=LEAD_RESET):
    """Levels that answer every read, a leaf cache that takes every
    prefetch, and time running from now."""
    bench = await bench_for(dut, prescaler=0)
    await restart(bench, prescaler, now, lead)
    return bench


async def restart(bench, prescaler, now=1000, lead=LEAD_RESET):
    """Reset, then the set-up of lead_bench, with an empty heap."""
    bench.heap.set_blocks({}, now)
    await bench.reset()
    bench.level_answers = True
    bench.prefetch_ready_share = 1.0
    bench.refuse_share = 0.0
    bench.set_lead(lead)
    await set_now(bench, now)
    bench.set_prescaler(prescaler)


def sent_since(bench, first):
    """(cycle, block, deadline) of every prefetch taken since index first."""
    return bench.prefetch_deadlines[first:]


def check_listing(sent, blocks, deadline, where, limit=16):
    """Every prefetch names a block of the deadline and carries it, no block
    is sent twice, and min(limit, all) of the blocks are sent."""
    names = [block for _, block, _ in sent]
    assert all(d == deadline for _, _, d in sent), \
        f"{where}: deadlines {[d for _, _, d in sent]}, expected {deadline}"
    assert len(set(names)) == len(names), f"{where}: a block sent twice: {names}"
    assert set(names) <= set(blocks), f"{where}: blocks {sorted(set(names) - set(blocks))} " \
                                      f"are not of deadline {deadline}"
    assert len(names) == min(limit, len(blocks)), \
        f"{where}: {len(names)} of {len(blocks)} blocks of {deadline} sent: {sorted(names)}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_every_block(dut):
    """Blocks of the next deadline T' spread over the rows, with later
    deadlines beside them: every block of T' is prefetched once with T', up
    to 16, and a block of a later deadline is not."""
    rng = random.Random(41)
    bench = await lead_bench(dut, prescaler=100)
    blocks = 1 << bench.block_bits
    for count in (1, 5, 16, 17, 40):
        await restart(bench, prescaler=100)
        now = int(dut.now.value)
        chosen = rng.sample(range(blocks), min(count + 6, blocks))
        near, later = chosen[:count], chosen[count:]
        if not later:
            near, later = chosen[:-1], chosen[-1:]
        minima = {block: ((now + 2) & TIME_MASK, rng.randrange(1 << bench.d_bits))
                  for block in near}
        for block in later:
            minima[block] = ((now + 9) & TIME_MASK, 0)
        first = len(bench.prefetches)
        await prefetch_round(bench, minima, now, 160)
        check_listing(sent_since(bench, first), near, (now + 2) & TIME_MASK, f"{count} blocks")


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_under_group_entry(dut):
    """A group of T is decided and its block misses without hiding, so every
    entry above it still shows T. Blocks of T' = T + 1 lie under those
    entries beside it, and one lies elsewhere. The walk follows the entries
    of T as well as of T' and prefetches every block of T' during the
    group, with T'."""
    bench = await lead_bench(dut, prescaler=100, now=3000)
    now = int(dut.now.value)
    blocks = 1 << bench.block_bits
    group = bench.block(0)
    count = min(6, blocks - 2)
    under = [bench.block(1 + n) for n in range(count)]
    # the top level's last entry covers the other end of the heap
    elsewhere = blocks - 1
    following = under + [elsewhere]
    driver = HeapDriver(bench, miss=400, hide=None, miss_blocks=[group])
    driver.add(group, now, 0)
    for index, block in enumerate(following):
        driver.add(block, now + 1, index % (1 << bench.d_bits))
    await driver.publish()
    first = len(bench.prefetches)
    await driver.run(300)
    assert bench.model.pending == 1, "the group's pop is not outstanding"
    during = [p for p in sent_since(bench, first) if p[1] != group]
    check_listing(during, following, (now + 1) & TIME_MASK, "during the group")
    await driver.drain()
    driver.check_events()


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_lead(dut):
    """A block of T' beyond the lead is not prefetched. It is prefetched
    once the tick at which now reaches T' begins within PREFETCH_LEAD
    cycles, and soon after that point, at several prescalers and leads."""
    cases = ((100, 320, 6), (384, 320, 3), (7, 320, 70), (1, 320, 400), (250, 120, 2),
             (50, 1000, 30), (600, 200, 2))
    bench = await lead_bench(dut, prescaler=0)
    for prescaler, lead, ahead in cases:
        await restart(bench, prescaler=prescaler, lead=lead)
        block = bench.block(5)
        await bench.idle(prescaler + 2)
        now = int(dut.now.value)
        deadline = (now + ahead) & TIME_MASK
        bench.heap.set_blocks({block: (deadline, 1)}, now)
        first = len(bench.prefetches)
        start = bench.cycle
        sent = None
        while int(dut.now.value) != deadline:
            await bench.step()
            if sent is None and len(bench.prefetches) > first:
                sent = bench.prefetches[first][0]
        reached = bench.cycle
        where = f"N={prescaler} lead={lead}"
        assert sent is not None, f"{where}: no prefetch before the deadline"
        early = reached - sent
        assert early <= lead + 2, f"{where}: prefetch {early} cycles before the tick of T'"
        if reached - start > lead + 100:
            assert early >= lead - 80, f"{where}: prefetch only {early} cycles before the tick"
        check_listing(sent_since(bench, first), [block], deadline, where)

    # with time held only a due deadline is fetched
    await restart(bench, prescaler=0)
    now = int(dut.now.value)
    later = await prefetch_round(bench, {bench.block(2): ((now + 1) & TIME_MASK, 0)}, now, 200)
    assert not later, f"time held: prefetched {later} for a deadline not yet due"


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_tick_and_lead_write(dut):
    """Ticks every 4 cycles while a walk lists 16 blocks spread over the
    heap: all are listed with their deadline. Then T' lies beyond a short
    lead, a write of PREFETCH_LEAD during the walk's wait brings it within,
    and the walk fetches it at once. A write back to a short lead stops
    the walk for a later deadline."""
    rng = random.Random(43)
    bench = await lead_bench(dut, prescaler=4)
    now = int(dut.now.value)
    blocks = rng.sample(range(1 << bench.block_bits), min(16, 1 << bench.block_bits))
    deadline = (now + 40) & TIME_MASK
    first = len(bench.prefetches)
    ticks = 0
    bench.heap.set_blocks({b: (deadline, 0) for b in blocks}, now)
    for _ in range(120):
        await bench.step()
        ticks += int(dut.tick.value)
    assert ticks > 20
    check_listing(sent_since(bench, first), blocks, deadline, "ticks in mid-walk")

    await restart(bench, prescaler=200, lead=40)
    now = int(dut.now.value)
    block = bench.block(6)
    deadline = (now + 3) & TIME_MASK
    first = len(bench.prefetches)
    assert not await prefetch_round(bench, {block: (deadline, 2)}, now, 150), \
        "prefetched beyond a lead of 40 cycles"
    bench.set_lead(1000)
    written = bench.cycle
    await bench.idle(80)
    sent = sent_since(bench, first)
    check_listing(sent, [block], deadline, "after the lead write")
    assert sent[0][0] - written <= 60, f"prefetch {sent[0][0] - written} cycles after the write"

    # a short lead again: the next deadline waits
    bench.set_lead(40)
    other = bench.block(9)
    now = int(dut.now.value)
    first = len(bench.prefetches)
    later = await prefetch_round(bench, {other: ((now + 3) & TIME_MASK, 0)}, now, 150)
    assert not later, f"prefetched {later} beyond a lead of 40 cycles"


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_refused(dut):
    """The leaf cache takes no prefetch for a while. The request holds its
    block and deadline, the walk keeps reading rather than waiting for it,
    and once the leaf cache takes requests every block of T' is sent once."""
    rng = random.Random(44)
    bench = await lead_bench(dut, prescaler=100)
    now = int(dut.now.value)
    blocks = rng.sample(range(1 << bench.block_bits), min(8, 1 << bench.block_bits))
    deadline = (now + 2) & TIME_MASK
    bench.prefetch_ready_share = 0.0
    bench.heap.set_blocks({b: (deadline, 1) for b in blocks}, now)
    await bench.idle(40)
    reads = bench.read_count
    await bench.idle(200)
    assert not bench.prefetches, "a refused prefetch was counted as taken"
    assert int(dut.root_lcache_prefetch_valid.value), "no request offered"
    assert bench.read_count - reads > 20, \
        f"only {bench.read_count - reads} row reads while the prefetch was refused"
    bench.prefetch_ready_share = 0.5
    await bench.idle(150)
    check_listing(sent_since(bench, 0), blocks, deadline, "after the refusal")


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_reset(dut):
    """Reset in the middle of a prefetch walk: no request and no row read
    leaves reset, and a walk after it lists its blocks in full."""
    rng = random.Random(45)
    bench = await lead_bench(dut, prescaler=100)
    bench.prefetch_ready_share = 0.3
    bench.refuse_share = 0.3
    now = int(dut.now.value)
    blocks = rng.sample(range(1 << bench.block_bits), min(16, 1 << bench.block_bits))
    bench.heap.set_blocks({b: ((now + 2) & TIME_MASK, 0) for b in blocks}, now)
    for _ in range(200):
        await bench.step()
        if int(dut.root_level_rd_valid.value) and bench.prefetches:
            break
    assert bench.prefetches, "no prefetch before the reset"
    await bench.reset()
    assert not int(dut.root_level_rd_valid.value), "row read out of reset"
    assert not int(dut.root_lcache_prefetch_valid.value), "prefetch request out of reset"
    await bench.step()
    assert not int(dut.root_lcache_prefetch_valid.value), "prefetch request after reset"
    bench.prefetch_ready_share = 1.0
    bench.refuse_share = 0.0
    await set_now(bench, 2000)
    bench.set_prescaler(100)
    first = len(bench.prefetches)
    await prefetch_round(bench, {b: (2002, 0) for b in blocks}, 2000, 200)
    check_listing(sent_since(bench, first), blocks, 2002, "after the reset")


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_no_answer(dut):
    """Reads that are never served are asked again and nothing is sent."""
    bench = await bench_for(dut, prescaler=0)
    bench.prefetch_ready_share = 1.0
    now = int(dut.now.value)
    bench.heap.set_blocks({bench.block(3): (now, 0)}, now)
    await bench.idle(200)
    assert bench.read_count > 30 and not bench.prefetches
    bench.level_answers = True
    await bench.idle(60)
    assert [block for _, block in bench.prefetches] == [bench.block(3)]


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_with_random_rows(dut):
    """Random answers, refusals and a random prefetch handshake beside root
    traffic: rows stay in range and the request is held until taken."""
    bench = await bench_for(dut, prescaler=1)
    bench.level_answers = True
    bench.random_rows = True
    bench.random_deadlines = 3
    bench.random_base = int(dut.now.value) + 40
    bench.refuse_share = 0.3
    bench.prefetch_ready_share = 0.4
    blocks = 1 << bench.block_bits
    marker_at = None
    for _ in range(3000):
        now = int(dut.now.value)
        kwargs = {}
        if bench.taken and marker_at is None:
            marker_at = bench.cycle + random.randrange(2, 30)
        if marker_at is not None and bench.cycle >= marker_at:
            kwargs["upd"] = dict(pop=1, **bench.root_update(now + random.randrange(-5, 60),
                                                            block=random.randrange(blocks)))
            marker_at = None
        elif random.random() < 0.05:
            kwargs["upd"] = bench.root_update(now + random.randrange(-3, 80),
                                              block=random.randrange(blocks))
        await bench.step(**kwargs)
    dut._log.info("%d EXPIREs, %d prefetches", len(bench.requests), len(bench.prefetches))
    assert len(bench.requests) > 20 and len(bench.prefetches) > 10


# ----------------------------------------------------------------------------
# Pops of one deadline
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_hidden_root_block(dut):
    """The root's block misses and is hidden: the root takes the next block
    of the deadline, or nothing, and gets the block back with its true
    minimum when the EXPIRE runs. No later deadline is popped meanwhile."""
    bench = await bench_for(dut, prescaler=0)
    bench.level_answers = True
    bench.prefetch_ready_share = 1.0
    await set_now(bench, 1000)
    first, second, later = bench.block(4), bench.block(1), bench.block(2)

    # the hidden block was the only one due: the root shows a later timer
    driver = HeapDriver(bench, miss=200, miss_blocks=[first])
    driver.add(first, 990, 1)
    driver.add(first, 1003, 2)
    driver.add(later, 995, 0)
    await driver.publish()
    await driver.run(60)
    assert driver.pops() == [(driver.pops()[0][0], first)], f"pops {bench.requests}"
    assert driver.root[1] == 995 and bench.model.pending == 1, \
        "the hidden block is still the root"
    await driver.drain()
    assert [(r[1], r[2]) for r in driver.runs] == [(first, 990), (later, 995)]
    run_first = driver.runs[0][0]
    assert driver.pops(995)[0][0] > run_first, "later deadline popped before the marker"
    assert driver.root == (1, 1003, (first << bench.d_bits) | 2), f"root {driver.root}"

    # the hidden block was the last valid one: the root goes invalid
    await bench.reset()
    await set_now(bench, 1000)
    driver = HeapDriver(bench, miss=150, miss_blocks=[first])
    driver.add(first, 990, 1)
    await driver.publish()
    invalid_seen = False
    for _ in range(120):
        await driver.step()
        invalid_seen |= bench.model.pending == 1 and not int(dut.root_min.value.to_unsigned()
                                                             >> (bench.slot_bits + 32))
    assert invalid_seen, "hiding the only block left the root valid"
    await driver.drain()
    assert len(driver.pops()) == 1 and driver.root == (0, 0, 0)

    # a second block of the deadline is popped while the first is hidden
    await bench.reset()
    await set_now(bench, 1000)
    driver = HeapDriver(bench, miss=200, miss_blocks=[first])
    driver.add(first, 990, 1)
    driver.add(second, 990, 3)
    driver.add(later, 995, 0)
    await driver.publish()
    await driver.drain()
    driver.check_events()
    runs = [(r[1], r[2]) for r in driver.runs]
    assert runs == [(second, 990), (first, 990), (later, 995)], f"runs {runs}"
    second_pop = [c for c, b in driver.pops() if b == second][0]
    assert second_pop < driver.runs[1][0], "second block waited for the hidden one"


@watchdog.test(WATCHDOG_CYCLES)
async def test_outstanding_limit(dut):
    """Many missing blocks of one deadline: exactly the window's limit of
    pops is outstanding, each block is popped once, and every timer ends."""
    bench = await bench_for(dut, prescaler=0)
    bench.level_answers = True
    bench.prefetch_ready_share = 1.0
    await set_now(bench, 5000)
    count = min(bench.pops_max + 5, 1 << bench.block_bits)
    blocks = [bench.block(7 * n + 3) for n in range(count)]
    driver = HeapDriver(bench, miss=300, miss_share=1.0)
    for index, block in enumerate(blocks):
        driver.add(block, 4990, index % (1 << bench.d_bits))
        driver.add(block, 6000 + index, (index + 1) % (1 << bench.d_bits))
    await driver.publish()
    await driver.drain()
    driver.check_events()
    popped = [b for _, b in driver.pops()]
    assert sorted(popped) == sorted(blocks), f"popped {popped}, blocks {blocks}"
    assert driver.max_pending == min(bench.pops_max, count), \
        f"at most {driver.max_pending} pops outstanding, limit {bench.pops_max}"
    # the first pops go out together, without waiting for markers
    first_run = driver.runs[0][0]
    early = [c for c, _ in driver.pops() if c < first_run]
    assert len(early) == min(bench.pops_max, count), f"{len(early)} pops before the first marker"


@watchdog.test(WATCHDOG_CYCLES)
async def test_recent_filter(dut):
    """Hitting EXPIREs whose updates are slow: a block still shown at the
    group's deadline is not asked for again while its pop is outstanding,
    and is popped again when it shows the deadline after its marker."""
    bench = await bench_for(dut, prescaler=0)
    bench.level_answers = True
    bench.prefetch_ready_share = 1.0
    await set_now(bench, 2000)
    blocks = [bench.block(n) for n in range(min(6, 1 << bench.block_bits))]
    driver = HeapDriver(bench, hit=60)
    for block in blocks:
        driver.add(block, 1990, 0)
    await driver.publish()
    await driver.drain()
    popped = [b for _, b in driver.pops()]
    assert sorted(popped) == sorted(blocks), f"popped {popped}"

    # a timer of the deadline written after the EXPIRE ran is popped again
    driver.add(blocks[0], 1990, 5 % (1 << bench.d_bits))
    await driver.publish()
    await driver.drain()
    assert [b for _, b in driver.pops()][len(blocks):] == [blocks[0]], f"pops {driver.pops()}"

    driver.check_events()


@watchdog.test(WATCHDOG_CYCLES)
async def test_groups_serialized(dut):
    """Blocks of two due deadlines, with misses: the later deadline is
    popped only after the last marker of the earlier one, and its own
    blocks then go out together."""
    bench = await bench_for(dut, prescaler=0)
    bench.level_answers = True
    bench.prefetch_ready_share = 1.0
    await set_now(bench, 3000)
    blocks = [bench.block(3 * n + 1) for n in range(min(8, 1 << bench.block_bits))]
    early, late = blocks[::2], blocks[1::2]
    driver = HeapDriver(bench, hit=25, miss=180, miss_blocks=early[:2] + late[:1])
    for block in early:
        driver.add(block, 2990, 1)
    for block in late:
        driver.add(block, 2995, 2)
    await driver.publish()
    await driver.drain()
    driver.check_events()
    last_early = max(c for c, _, d in driver.runs if d == 2990)
    first_late = min(c for c, _ in driver.pops(2995))
    assert first_late > last_early, \
        f"deadline 2995 popped at {first_late}, last marker of 2990 at {last_early}"
    assert sorted(b for _, b in driver.pops(2990)) == sorted(early)
    assert sorted(b for _, b in driver.pops(2995)) == sorted(late)


@watchdog.test(WATCHDOG_CYCLES)
async def test_tick_within_group(dut):
    """Groups that last several ticks, with blocks of the next deadlines
    falling due meanwhile: events keep the deadline order, the walk's list
    is used across ticks and every timer ends."""
    bench = await bench_for(dut, prescaler=0)
    bench.level_answers = True
    bench.prefetch_ready_share = 1.0
    await set_now(bench, 100)
    bench.set_prescaler(24)
    rng = random.Random(5)
    blocks = 1 << bench.block_bits
    driver = HeapDriver(bench, hit=25, miss=120, miss_share=0.5, seed=9)
    for index in range(min(40, blocks)):
        block = rng.randrange(blocks)
        driver.add(block, 102 + index // 6, rng.randrange(1 << bench.d_bits))
    await driver.publish()
    await driver.drain(limit=30000, everything=True)
    driver.check_events()
    ticks_in_groups = sum(1 for (c0, _, d0), (c1, _, d1) in zip(driver.runs, driver.runs[1:])
                          if d0 == d1 and c1 - c0 > 24)
    dut._log.info("%d pops, %d runs, %d long gaps within a group", len(bench.requests),
                  len(driver.runs), ticks_in_groups)
    assert not driver.timers or not any(driver.timers.values())
    assert bench.overlapped > (5 if blocks >= 16 else 1), f"only {bench.overlapped} pops overlapped"


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_next_group(dut):
    """While every block of the group is hidden behind its miss, the walk
    reads past the hidden entries and prefetches the blocks of the next
    deadline."""
    bench = await bench_for(dut, prescaler=0)
    bench.level_answers = True
    bench.prefetch_ready_share = 1.0
    await set_now(bench, 700)
    bench.set_prescaler(100)
    await bench.idle(5)
    now = int(dut.now.value)
    group = [bench.block(n) for n in (0, 1)]
    following = [bench.block(n) for n in (2, 3)]
    driver = HeapDriver(bench, miss=300, miss_blocks=group)
    for block in group:
        driver.add(block, now, 0)
    for block in following:
        driver.add(block, now + 1, 1)
    await driver.publish()
    await driver.run(250)
    assert bench.model.pending == len(group), "the group's pops are not all outstanding"
    assert set(following) <= set(driver.busy_prefetches), \
        f"prefetched {driver.busy_prefetches} during the group, expected {following}"
    await driver.drain()
    driver.check_events()


@watchdog.test(WATCHDOG_CYCLES)
async def test_random_groups(dut):
    """Random deadlines and misses over many ticks, with updates of the
    walk's rows at random: order, limit and group rules hold."""
    bench = await bench_for(dut, prescaler=0)
    bench.level_answers = True
    bench.refuse_share = 0.2
    bench.prefetch_ready_share = 0.7
    await set_now(bench, 0xFFFFFF00)
    bench.set_prescaler(10)
    rng = random.Random(21)
    blocks = 1 << bench.block_bits
    driver = HeapDriver(bench, hit=20, miss=90, miss_share=0.4, seed=22)
    for _ in range(8):
        now = int(dut.now.value)
        for _ in range(rng.randrange(10, 50)):
            driver.add(rng.randrange(blocks), now + rng.randrange(0, 8),
                       rng.randrange(1 << bench.d_bits))
        await driver.publish()
        await driver.run(rng.randrange(50, 400))
    await driver.drain(limit=40000, everything=True)
    driver.check_events()
    dut._log.info("%d pops, at most %d outstanding", len(driver.pops()), driver.max_pending)
    assert driver.max_pending >= min(bench.pops_max, 4)


# ----------------------------------------------------------------------------
# Group enumeration
# ----------------------------------------------------------------------------

# Cycles from a decision until the enumeration has listed a block at the
# measurement geometry, with every read served: 3 reads in series of 2 cycles
# each, their scans and the list. The bound is loose on purpose.
ENUM_FIRST = 40


def groups_of(bench, first=0):
    """The requests since index first, cut at each decision, as lists of
    (cycle, block, deadline)."""
    starts = {cycle for cycle, _ in bench.decisions}
    groups = []
    for cycle, (block, deadline) in bench.requests[first:]:
        if cycle in starts or not groups:
            groups.append([])
        groups[-1].append((cycle, block, deadline))
    return groups


def spread_blocks(bench, count, rng):
    """count distinct blocks, spread over the level rows."""
    return rng.sample(range(1 << bench.block_bits), min(count, 1 << bench.block_bits))


async def enum_bench(dut, now=4000):
    bench = await bench_for(dut, prescaler=0)
    bench.level_answers = True
    bench.prefetch_ready_share = 1.0
    await set_now(bench, now)
    return bench


@watchdog.test(WATCHDOG_CYCLES)
async def test_enum_group_of_one(dut):
    """One block of the due deadline: one EXPIRE, no further pop, and the
    next deadline only after its marker."""
    bench = await enum_bench(dut)
    block = bench.block(5)
    other = bench.block(6)
    driver = HeapDriver(bench, hit=40)
    driver.add(block, 3990, 2)
    driver.add(other, 3995, 1)
    await driver.publish()
    await driver.drain()
    driver.check_events()
    groups = groups_of(bench)
    assert [[(b, d) for _, b, d in g] for g in groups] == [[(block, 3990)], [(other, 3995)]], \
        f"groups {groups}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_enum_group_of_sixteen(dut):
    """A group of as many blocks as the outstanding limit, every one missing
    and none hidden: every block is asked for before the first marker, all
    within a bound of the decision, and each one once."""
    bench = await enum_bench(dut)
    rng = random.Random(3)
    blocks = spread_blocks(bench, bench.pops_max, rng)
    driver = HeapDriver(bench, miss=300, hide=None, miss_share=1.0)
    for index, block in enumerate(blocks):
        driver.add(block, 3990, index % (1 << bench.d_bits))
        driver.add(block, 5000 + index, (index + 1) % (1 << bench.d_bits))
    await driver.publish()
    await driver.drain()
    driver.check_events()
    groups = groups_of(bench)
    popped = [b for _, b, _ in groups[0]]
    assert sorted(popped) == sorted(blocks), f"popped {popped}, blocks {blocks}"
    decided = groups[0][0][0]
    first_run = driver.runs[0][0]
    last_pop = groups[0][-1][0]
    bound = ENUM_FIRST + 2 * len(blocks) + 4 * (bench.levels - 1) * 8
    assert last_pop < first_run, f"last pop at {last_pop}, first marker at {first_run}"
    assert last_pop - decided <= bound, \
        f"{len(blocks)} blocks listed {last_pop - decided} cycles after the decision"
    assert driver.max_pending == len(blocks)


@watchdog.test(WATCHDOG_CYCLES)
async def test_enum_beyond_list(dut):
    """More blocks of the deadline than the list holds, none hidden: the
    first pops fill the window, the rest follow as markers return, all in
    one group, and each block is asked for once."""
    bench = await enum_bench(dut)
    rng = random.Random(4)
    count = min(bench.pops_max + 10, 1 << bench.block_bits)
    blocks = spread_blocks(bench, count, rng)
    driver = HeapDriver(bench, miss=200, hit=30, hide=None, miss_share=0.5, seed=5)
    for index, block in enumerate(blocks):
        driver.add(block, 3990, index % (1 << bench.d_bits))
    await driver.publish()
    await driver.drain()
    driver.check_events()
    groups = groups_of(bench)
    popped = sorted(b for g in groups for _, b, _ in g)
    assert popped == sorted(blocks), f"popped {popped}, blocks {sorted(blocks)}"
    assert driver.max_pending == min(bench.pops_max, count)
    early = [c for c, _, _ in groups[0] if c < driver.runs[0][0]]
    assert len(early) == min(bench.pops_max, count), f"{len(early)} pops before the first marker"
    if count > bench.pops_max:
        assert len(groups[0]) > bench.pops_max, \
            f"group of {len(groups[0])} pops, the rest left to later decisions"


@watchdog.test(WATCHDOG_CYCLES)
async def test_enum_under_hidden_entry(dut):
    """The root block misses and is hidden before the first enumeration read
    is served. Its siblings of the deadline under the same level entry are
    listed, the hidden block is not asked for again, and no later deadline
    is popped before its marker."""
    bench = await enum_bench(dut)
    d = 1 << bench.d_bits
    row = bench.block(3 * d) // d * d
    hidden, siblings = row, [row + 1, row + d - 1]
    later = bench.block(row + 2)
    driver = HeapDriver(bench, miss=250, hide=3, hit=30, miss_blocks=[hidden])
    driver.add(hidden, 3980, 0)
    for block in siblings:
        driver.add(block, 3980, 1)
    driver.add(later, 3985, 1)
    bench.refuse_share = 1.0
    await driver.publish()
    for _ in range(20):
        await driver.step()
    assert hidden in driver.hidden, "the root block was not hidden"
    bench.refuse_share = 0.0
    await driver.drain()
    driver.check_events()
    groups = groups_of(bench)
    first = [b for _, b, _ in groups[0]]
    assert sorted(first) == sorted([hidden] + siblings), f"first group {first}"
    assert all(d == 3980 for _, _, d in groups[0])
    run_hidden = [c for c, b, _ in driver.runs if b == hidden][0]
    assert all(c > run_hidden for c, (_, dl) in bench.requests if dl == 3985)


@watchdog.test(WATCHDOG_CYCLES)
async def test_enum_rearmed_block(dut):
    """A block is re-armed at the group's deadline after its EXPIRE ran,
    while a missing block keeps the group open. The block leaves the filter
    with its marker and is asked for again within the same group, before
    the group's last marker."""
    bench = await enum_bench(dut)
    # the quick block lies ahead of the slow one at the root
    quick, slow = sorted({bench.block(9), bench.block(40)})
    driver = HeapDriver(bench, hit=20, miss=300, hide=None, miss_blocks=[slow])
    driver.add(quick, 3990, 1)
    driver.add(slow, 3990, 2)
    await driver.publish()
    while not any(b == quick for _, b, _ in driver.runs):
        await driver.step()
    assert bench.model.pending, "the group ended before the re-arm"
    driver.add(quick, 3990, 3)
    await driver.publish(written=quick)
    await driver.drain()
    driver.check_events()
    popped = [b for _, b in driver.pops()]
    assert popped.count(quick) == 2, f"pops {driver.pops()}"
    groups = groups_of(bench)
    assert [b for _, b, _ in groups[0]].count(quick) == 2, f"groups {groups}"
    again = [c for c, b in driver.pops() if b == quick][1]
    last_marker = max(c for c, _ in driver.markers)
    assert [b for c, b in driver.markers if c == last_marker] == [slow]
    assert again < last_marker, \
        f"re-armed block popped at {again}, after the group's last marker at {last_marker}"
    offsets = sorted(offset for _, _, block, _, offset in driver.events if block == quick)
    assert offsets == [1, 3], f"events of the re-armed block {offsets}"


def check_not_outstanding(driver):
    """Every EXPIRE of a block after its first is asked for only once the
    markers of all earlier EXPIREs of that block have reached the root."""
    asked = {}
    for cycle, block in driver.pops():
        before = asked.get(block, 0)
        returned = sum(1 for c, b in driver.markers if b == block and c < cycle)
        assert returned >= before, \
            f"cycle {cycle}: block {block} asked for again while its EXPIRE is outstanding, " \
            f"pops {[c for c, b in driver.pops() if b == block]}, " \
            f"markers {[c for c, b in driver.markers if b == block]}"
        asked[block] = before + 1


@watchdog.test(WATCHDOG_CYCLES)
async def test_enum_slow_hide_wide_group(dut):
    """A group of more blocks than twice the outstanding limit. The root
    block's EXPIRE misses and hides its block only after a long wait, while
    the others hit quickly, so the root shows it through many raises. It is
    not asked for again while its EXPIRE is outstanding."""
    bench = await enum_bench(dut)
    rng = random.Random(14)
    blocks = 1 << bench.block_bits
    count = min(2 * bench.pops_max + 12, blocks)
    slow = bench.block(0)
    others = rng.sample(range(1, blocks), count - 1)
    driver = HeapDriver(bench, hit=20, miss=400, hide=300, miss_blocks=[slow])
    driver.add(slow, 3990, 1)
    for index, block in enumerate(others):
        driver.add(block, 3990, index % (1 << bench.d_bits))
    await driver.publish()
    await driver.drain()
    driver.check_events()
    check_not_outstanding(driver)
    popped = sorted(set(b for _, b in driver.pops()))
    assert popped == sorted([slow] + others), f"popped {popped}"
    slow_run = [c for c, b, _ in driver.runs if b == slow][0]
    raised = len([c for c, _ in driver.pops() if c < slow_run])
    dut._log.info("%d blocks, %d raises while the slow block was outstanding", count, raised)
    # with fewer blocks than the old filter held the case cannot arise, and
    # the rule is still checked
    if blocks > 2 * bench.pops_max:
        assert raised > 2 * bench.pops_max + 1, f"only {raised} raises before the slow run"


@watchdog.test(WATCHDOG_CYCLES)
async def test_enum_tick_and_now_write(dut):
    """Ticks every few cycles during enumerations, then a write of now once
    the root is idle, then another group: every group is listed in full and
    events keep their order. The idle flag stays low through every group."""
    bench = await enum_bench(dut, now=100)
    rng = random.Random(8)
    bench.set_prescaler(3)
    driver = HeapDriver(bench, hit=25, miss=120, miss_share=0.6, seed=3)
    for block in spread_blocks(bench, 12, rng):
        driver.add(block, 101, rng.randrange(1 << bench.d_bits))
    for block in spread_blocks(bench, 6, rng):
        driver.add(block, 103, rng.randrange(1 << bench.d_bits))
    await driver.publish()
    busy_seen = 0
    for _ in range(4000):
        await driver.step()
        if bench.model.pending:
            busy_seen += 1
            assert not int(dut.root_csr_idle.value), "idle flag during a group"
        if not bench.model.pending and not driver.actions and not any(driver.timers.values()):
            break
    assert busy_seen, "no group seen"
    driver.check_events()
    await bench.idle(4)
    await set_now(bench, 7000)
    first = len(bench.requests)
    driver = HeapDriver(bench, hit=25, miss=120, hide=None, miss_share=1.0, seed=4)
    blocks = spread_blocks(bench, 10, rng)
    for block in blocks:
        driver.add(block, 6999, 0)
    await driver.publish()
    await driver.drain()
    driver.check_events()
    popped = sorted(b for _, (b, _) in bench.requests[first:])
    assert popped == sorted(blocks), f"after the write: popped {popped}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_enum_reset(dut):
    """Reset in the middle of an enumeration: no request and no row read
    leaves reset, and a group after it is listed in full."""
    bench = await enum_bench(dut)
    rng = random.Random(12)
    driver = HeapDriver(bench, miss=300, hide=None, miss_share=1.0)
    for block in spread_blocks(bench, 12, rng):
        driver.add(block, 3990, 0)
    await driver.publish()
    for _ in range(12):
        await driver.step()
    assert bench.model.pending, "no group before the reset"
    await bench.reset()
    assert not int(dut.root_level_rd_valid.value), "row read out of reset"
    await bench.idle(3)
    await set_now(bench, 4000)
    bench.heap.set_blocks({}, 4000)
    await bench.idle(50)
    assert not int(dut.root_order_expire_valid.value)
    first = len(bench.requests)
    driver = HeapDriver(bench, miss=300, hide=None, miss_share=1.0)
    blocks = spread_blocks(bench, 12, rng)
    for block in blocks:
        driver.add(block, 3990, 1)
    await driver.publish()
    await driver.drain()
    driver.check_events()
    popped = sorted(b for _, (b, _) in bench.requests[first:])
    assert popped == sorted(blocks), f"after reset: popped {popped}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_enum_random(dut):
    """Random groups of 1 to 30 blocks with misses, hiding, refused reads and
    ticks. The bench checks every EXPIRE against its group's deadline and
    that no decision comes while a marker is out. Every timer ends, and no
    block is asked for twice within a group without cause."""
    bench = await enum_bench(dut, now=0xFFFFFF80)
    bench.refuse_share = 0.3
    bench.prefetch_ready_share = 0.6
    bench.set_prescaler(40)
    rng = random.Random(31)
    blocks = 1 << bench.block_bits
    driver = HeapDriver(bench, hit=22, miss=150, hide=8, miss_share=0.6, seed=32)
    largest = 0
    for _ in range(10):
        now = int(dut.now.value)
        size = rng.randrange(1, 31)
        deadline = (now + rng.randrange(1, 4)) & TIME_MASK
        for block in rng.sample(range(blocks), min(size, blocks)):
            driver.add(block, deadline, rng.randrange(1 << bench.d_bits))
        await driver.publish()
        await driver.run(rng.randrange(100, 500))
    await driver.drain(limit=60000, everything=True)
    driver.check_events()
    for group in groups_of(bench):
        assert len({d for _, _, d in group}) == 1, f"mixed deadlines in {group}"
        largest = max(largest, len(group))
    dut._log.info("%d pops in %d groups, largest %d, at most %d outstanding",
                  len(bench.requests), len(bench.decisions), largest, driver.max_pending)
    assert driver.max_pending == min(bench.pops_max, blocks)


@watchdog.test(WATCHDOG_CYCLES)
async def test_enum_window_stalled(dut):
    """The window takes no EXPIRE for a while after a decision, so the
    enumeration fills the list and then waits. Once the window takes them,
    every listed block goes out back to back before the first marker, and
    the blocks beyond the list follow in the same group."""
    bench = await enum_bench(dut)
    rng = random.Random(6)
    count = min(2 * bench.pops_max, 1 << bench.block_bits)
    blocks = spread_blocks(bench, count, rng)
    driver = HeapDriver(bench, miss=250, hide=None, miss_share=1.0)
    for index, block in enumerate(blocks):
        driver.add(block, 3990, index % (1 << bench.d_bits))
    bench.expire_ready = 0
    await driver.publish()
    for _ in range(150):
        await driver.step()
    assert len(bench.requests) == 1 and not driver.runs, "an EXPIRE was taken while stalled"
    bench.expire_ready = 1
    await driver.drain()
    driver.check_events()
    groups = groups_of(bench)
    first_run = driver.runs[0][0]
    early = [c for c, _, _ in groups[0] if c < first_run]
    assert len(early) == min(bench.pops_max, count), f"{len(early)} pops before the first marker"
    assert early[-1] - early[1] <= 2 * len(early) + 4, f"pops spread over {early}"
    popped = sorted(b for g in groups for _, b, _ in g)
    assert popped == sorted(blocks), f"popped {popped}"
    # the list held the blocks beyond the window, so they all go out as the
    # first markers return, with no block left to rise through the root
    assert len(groups) == 1, f"{len(groups)} groups of one deadline"
    if count > bench.pops_max:
        second_runs = driver.runs[bench.pops_max][0]
        assert all(c < second_runs for c, _, _ in groups[0]), \
            f"pops {groups[0]}, first run of the second round at {second_runs}"
