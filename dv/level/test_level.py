# ============================================================================
# test_level.py
# Directed tests of one heap level
# ============================================================================

import random

import cocotb

from level_bench import LevelBench
import watchdog

WATCHDOG_CYCLES = 200_000

HORIZON = (1 << 31) - 1


async def bench_for(dut):
    bench = LevelBench(dut)
    await bench.start()
    return bench


def some_rows(bench, count):
    rows = list(range(bench.g.rows))
    random.shuffle(rows)
    return rows[:count]


# ----------------------------------------------------------------------------
# Initialization
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_init_clears_rows(dut):
    """Every row is invalid after reset, even when it held entries before."""
    bench = await bench_for(dut)
    g = bench.g

    # fill every row with early deadlines
    for row in range(g.rows):
        for pos in random.sample(range(g.d), min(g.d, 3)):
            await bench.step(bench.entry(row * g.d + pos, bench.now + 10 + pos))
    await bench.drain()

    await bench.reset()

    # one late entry per row must become the row minimum alone
    received = bench.received
    for row in range(g.rows):
        node = row * g.d + random.randrange(g.d)
        await bench.step(bench.entry(node, bench.now + HORIZON - 100))
    await bench.drain()
    assert bench.received - received == g.rows

    # and every other position reads back invalid
    for row in range(g.rows):
        await bench.step(read=row)
    await bench.drain()
    assert bench.reads_served == g.rows


# ----------------------------------------------------------------------------
# Forwarding between updates of one row (R14)
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_same_row_back_to_back(dut):
    """Pairs of updates to one row at every spacing through the pipeline."""
    bench = await bench_for(dut)
    g = bench.g
    rows = some_rows(bench, 4)

    for gap in range(g.latency + 3):
        for row in rows:
            base = row * g.d
            a, b = random.sample(range(g.d), 2)
            t = bench.now + 1000

            # same value twice: the second changes nothing
            await bench.step(bench.entry(base + a, t))
            await bench.idle(gap)
            await bench.step(bench.entry(base + a, t))
            await bench.idle(gap)

            # earlier entry, then removed again: the minimum goes back
            await bench.step(bench.entry(base + b, t - 50))
            await bench.idle(gap)
            await bench.step(bench.entry(base + b, t, valid=0))
            await bench.idle(gap)

            # the minimum entry raised above the other, then restored
            await bench.step(bench.entry(base + b, t + 20))
            await bench.idle(gap)
            await bench.step(bench.entry(base + a, t + 40))
            await bench.idle(gap)
            await bench.step(bench.entry(base + a, t))
            await bench.idle(gap)

            # clear the row
            await bench.step(bench.entry(base + a, 0, valid=0))
            await bench.step(bench.entry(base + b, 0, valid=0))
        await bench.drain()


@watchdog.test(WATCHDOG_CYCLES)
async def test_same_entry_every_cycle(dut):
    """One entry rewritten every cycle, alone and next to a fixed minimum."""
    bench = await bench_for(dut)
    g = bench.g
    row = some_rows(bench, 1)[0]
    node = row * g.d + g.d - 1
    t = bench.now + 5000

    for i in range(40):
        await bench.step(bench.entry(node, t + (i % 3) * 10, valid=int(i % 5 != 4)))
    await bench.step(bench.entry(row * g.d, t + 15))
    for i in range(40):
        await bench.step(bench.entry(node, t + (i % 4) * 10, valid=int(i % 7 != 6)))
    await bench.drain()

    # random bursts on two rows with short gaps
    rows = some_rows(bench, 2)
    for _ in range(400):
        row = random.choice(rows)
        node = row * g.d + random.randrange(g.d)
        await bench.step(bench.entry(node, bench.now + random.randrange(1, 64),
                                     valid=int(random.random() < 0.8)))
        if random.random() < 0.3:
            await bench.idle(random.randrange(1, g.latency + 2))
    await bench.drain()


# ----------------------------------------------------------------------------
# Order of entries
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_invalid_entries(dut):
    """Invalid entries lose every compare, and an empty row sends invalid."""
    bench = await bench_for(dut)
    g = bench.g
    row = some_rows(bench, 1)[0]
    base = row * g.d
    t = bench.now + 300

    await bench.step(bench.entry(base + 1, 0, valid=0))
    await bench.step(bench.entry(base + 1, 0, valid=0, pop=1))
    await bench.step(bench.entry(base + g.d - 1, t + HORIZON // 2))
    await bench.step(bench.entry(base + 0, t))
    await bench.step(bench.entry(base + 0, t, valid=0))
    await bench.step(bench.entry(base + g.d - 1, 0, valid=0))
    await bench.step(bench.entry(base + 2, t))
    await bench.step(bench.entry(base + 2, 0, valid=0, gate=1, gate_id=9))
    await bench.drain()
    assert bench.received == 7


@watchdog.test(WATCHDOG_CYCLES)
async def test_ties(dut):
    """Equal deadlines go to the lower position, and a new index on the same
    entry changes the slot."""
    bench = await bench_for(dut)
    g = bench.g
    row = some_rows(bench, 1)[0]
    base = row * g.d
    t = bench.now + 777

    await bench.step(bench.entry(base + 5 % g.d, t))
    await bench.step(bench.entry(base + 2, t))
    await bench.step(bench.entry(base + 3, t))
    await bench.step(bench.entry(base + 1, t))
    await bench.step(bench.entry(base + 1, t, valid=0))
    await bench.step(bench.entry(base + 2, t, index=(1 << g.index_bits) - 1))
    await bench.step(bench.entry(base + 0, t + 1))
    await bench.step(bench.entry(base + 2, t + 2))
    await bench.drain()
    assert bench.received == (4 if g.d == 4 else 6)


@watchdog.test(WATCHDOG_CYCLES)
async def test_time_wrap(dut):
    """Keys stay ordered while now crosses the 32-bit wrap."""
    bench = await bench_for(dut)
    g = bench.g
    bench.now = 0xFFFFFF00
    bench.now_step = 3
    rows = some_rows(bench, 3)

    # overdue, near and far deadlines on both sides of the wrap
    for i in range(600):
        row = random.choice(rows)
        node = row * g.d + random.randrange(g.d)
        ahead = random.choice([-200, -1, 0, 1, 50, 255, 300, HORIZON // 4, HORIZON - 1000])
        await bench.step(bench.entry(node, bench.now + ahead + random.randrange(8)))
        if i % 50 == 49:
            await bench.idle(g.latency)
    await bench.drain()
    assert bench.now < 0x1000, "now did not wrap"


@cocotb.test()
async def test_hide_and_restore(dut):
    """An entry made invalid while its EXPIRE waits for a fill, then given
    back its block's true minimum with the pop marker, at every spacing: the
    row minimum moves to the next entry or goes invalid, and comes back."""
    bench = await bench_for(dut)
    g = bench.g
    rows = some_rows(bench, 3)
    t = bench.now + 500
    for gap in range(g.latency + 3):
        for row in rows:
            base = row * g.d
            hidden, other = random.sample(range(g.d), 2)

            # the hidden entry is the row minimum and another entry is later
            await bench.step(bench.entry(base + hidden, t))
            await bench.step(bench.entry(base + other, t + 7))
            await bench.idle(g.latency)
            await bench.step(bench.entry(base + hidden, 0, valid=0))
            await bench.idle(gap)
            await bench.step(bench.entry(base + hidden, t + 3, pop=1))
            await bench.idle(g.latency)

            # the only valid entry of the row is hidden and comes back unchanged
            await bench.step(bench.entry(base + other, 0, valid=0))
            await bench.step(bench.entry(base + hidden, 0, valid=0))
            await bench.idle(gap)
            await bench.step(bench.entry(base + hidden, t + 3, pop=1))
            await bench.idle(g.latency)

            # a hidden entry that is not the row minimum: only the marker moves
            await bench.step(bench.entry(base + other, t))
            await bench.step(bench.entry(base + hidden, 0, valid=0))
            await bench.idle(gap)
            await bench.step(bench.entry(base + hidden, t + 3, pop=1))
            await bench.step(bench.entry(base + other, 0, valid=0))
            await bench.step(bench.entry(base + hidden, 0, valid=0))
            await bench.drain()
    assert bench.markers_in == bench.markers_out


# ----------------------------------------------------------------------------
# Markers and throughput
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_markers(dut):
    """Pop and gate markers leave in arrival order, alone or with updates."""
    bench = await bench_for(dut)
    g = bench.g
    rows = some_rows(bench, 3)
    gate_id = 0
    for _ in range(500):
        row = random.choice(rows)
        node = row * g.d + random.randrange(g.d)
        pop = int(random.random() < 0.3)
        gate = int(random.random() < 0.4)
        gate_id = (gate_id + 1) % 64
        kind = random.random()
        if kind < 0.4:
            msg = bench.marker(node, pop=pop, gate=gate, gate_id=gate_id)
        else:
            msg = bench.entry(node, bench.now + random.randrange(100),
                              valid=int(kind < 0.9), pop=pop, gate=gate, gate_id=gate_id)
        await bench.step(msg)
    await bench.drain()
    assert bench.markers_in == bench.markers_out


@watchdog.test(WATCHDOG_CYCLES)
async def test_sustained_rate(dut):
    """One message every cycle, every answer at the fixed latency."""
    bench = await bench_for(dut)
    g = bench.g
    rows = some_rows(bench, min(g.rows, 6))
    count = 1500
    first = bench.cycle
    for i in range(count):
        row = rows[0] if i % 3 == 0 else random.choice(rows)
        node = row * g.d + random.randrange(g.d)
        msg = bench.entry(node, bench.now + random.randrange(1, 1 << 20),
                          valid=int(random.random() < 0.85),
                          pop=int(i % 17 == 0), gate=int(i % 5 == 0), gate_id=i % 64)
        await bench.step(msg)
    assert bench.cycle - first == count
    await bench.drain()
    assert bench.sent == count


# ----------------------------------------------------------------------------
# Reset and prefetch reads
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_mid_traffic(dut):
    """A reset drops every message in flight and clears the rows."""
    bench = await bench_for(dut)
    g = bench.g
    rows = some_rows(bench, min(g.rows, 4))
    for round_ in range(3):
        for _ in range(50 + 7 * round_):
            row = random.choice(rows)
            node = row * g.d + random.randrange(g.d)
            await bench.step(bench.entry(node, bench.now + random.randrange(1, 500),
                                         gate=1, gate_id=5))
        await bench.reset(cycles=1 + round_)
        await bench.step(bench.entry(rows[0] * g.d, bench.now + HORIZON - 1))
        await bench.drain()
    for row in rows:
        await bench.step(read=row)
    await bench.drain()


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_reads(dut):
    """Reads return stored rows with full slots and take only idle cycles."""
    bench = await bench_for(dut)
    g = bench.g
    rows = some_rows(bench, min(g.rows, 8))
    for _ in range(200):
        row = random.choice(rows)
        await bench.step(bench.entry(row * g.d + random.randrange(g.d),
                                     bench.now + random.randrange(1, 1000)))
    await bench.drain()

    # idle: every read is answered with the model row
    for row in rows:
        await bench.step(read=row)
    await bench.drain()
    assert bench.reads_served == len(rows)

    # busy: no read is answered while every cycle carries an update
    served = bench.reads_served
    for _ in range(30):
        row = random.choice(rows)
        await bench.step(bench.entry(row * g.d + random.randrange(g.d), bench.now + 100),
                         read=random.choice(rows))
    await bench.drain()
    assert bench.reads_served == served

    # a read at every distance behind an update of the same row
    row = rows[0]
    for distance in range(g.latency + 2):
        await bench.step(bench.entry(row * g.d + distance % g.d, bench.now + 40 + distance))
        await bench.idle(distance)
        await bench.step(read=row)
        await bench.drain()


@watchdog.test(WATCHDOG_CYCLES)
async def test_reads_under_full_load(dut):
    """A root read offered in every cycle for 1,200 cycles while a message
    arrives in every cycle, most of them entry updates of the rows read.
    Every message leaves at the fixed latency, a read is served only in a
    cycle without an entry update, and every served read returns the row
    with the updates still in the pipeline applied."""
    bench = await bench_for(dut)
    g = bench.g
    rows = some_rows(bench, min(g.rows, 3))
    count = 1200
    first = bench.cycle
    for i in range(count):
        row = random.choice(rows)
        node = row * g.d + random.randrange(g.d)
        if random.random() < 0.75:
            msg = bench.entry(node, bench.now + random.randrange(1, 1 << 16),
                              valid=int(random.random() < 0.9),
                              pop=int(i % 7 == 0), gate=int(i % 11 == 0), gate_id=i % 64)
        else:
            msg = bench.marker(node, pop=int(i % 2 == 0), gate=int(i % 2 == 1), gate_id=i % 64)
        await bench.step(msg, read=random.choice(rows))
    assert bench.cycle - first == count
    await bench.drain()
    assert bench.sent == count
    assert bench.markers_in == bench.markers_out
    dut._log.info("%d reads served, %d of them behind an update in flight, %d refused",
                  bench.reads_served, bench.reads_in_flight, bench.reads_refused)
    assert bench.reads_served > count // 8
    assert bench.reads_in_flight > count // 16
    assert bench.reads_refused > count // 2
