# ============================================================================
# test_alloc.py
# Directed tests of the allocator
# ============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from alloc_bench import AllocBench
from order_model import ARMED, FREE, GEN_MASK, HARVEST_TAKE, RESERVED
import watchdog

WATCHDOG_CYCLES = 200_000

STASH_DEPTH = 16
HANDOVER_MAX = 4


async def cycles(bench, count):
    for _ in range(count):
        await RisingEdge(bench.dut.clk)


async def wait_for(bench, condition, limit=5000):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(bench.dut.clk)
    raise AssertionError("condition not reached")


async def started(dut, seed):
    bench = AllocBench(dut, seed=seed)
    await bench.start()
    await bench.wait_init()
    return bench


def check(bench):
    slots = [slot for _, slot, _ in bench.taken]
    errors = list(bench.errors)
    live = {}
    for cycle, slot, gen in bench.taken:
        if live.get(slot) is not None and live[slot] == gen:
            errors.append(f"cycle {cycle}: slot {slot} handed out twice with generation {gen}")
        live[slot] = gen
    assert not errors, "\n".join(errors[:10])
    return slots


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_last_free_slot(dut):
    """STARTs back to back at the last free slot get it once, then see FULL."""
    bench = await started(dut, seed=1)
    geometry = bench.geometry
    total = geometry.blocks * geometry.d
    last = total - 3
    for slot in range(total):
        if slot != last:
            bench.occupy(slot, gen=7)
    await wait_for(bench, lambda: not bench.counts)
    await wait_for(bench, lambda: int(dut.alloc_order_stash_valid.value) == 1)
    mark = bench.cycle
    bench.takes_wanted = 2
    await cycles(bench, 40)
    slots = check(bench)
    assert slots == [last], f"slots handed out: {slots}"
    assert bench.taken[0][2] == 1, "generation of a zeroed slot's first timer must be 1"
    assert int(dut.alloc_order_full.value) == 1, "full not raised with nothing free"
    assert bench.takes_wanted == 1
    assert bench.block_free(last // geometry.d) == 0
    assert all(full == 0 for cycle, full in bench.full_seen if cycle < mark)


@watchdog.test(WATCHDOG_CYCLES)
async def test_generation_and_spread(dut):
    """Slots come back with the generation bumped, and harvests spread over blocks."""
    bench = await started(dut, seed=2)
    geometry = bench.geometry
    bench.return_credits = True
    bench.take_rate = 0.5
    # The descent visits every block before it comes back to one, so a small
    # heap runs long enough to reuse slots.
    slots = geometry.blocks * geometry.d
    for round_ in range(240 if slots > 256 else 240 + 2 * slots):
        await cycles(bench, 2)
        if bench.taken and bench.random.random() < 0.5:
            _, slot, _ = bench.taken[bench.random.randrange(len(bench.taken))]
            if bench.leaf.entry(slot).state == 1:
                bench.stop(slot)
    bench.take_rate = 0.0
    await cycles(bench, 60)
    check(bench)
    # A block harvested again right after its own harvest came from its
    # resident line, not from the descent, so it counts once.
    blocks = [block for _, block in bench.requests]
    blocks = [b for i, b in enumerate(blocks) if i == 0 or b != blocks[i - 1]]
    sample = blocks[: min(len(blocks), geometry.blocks, 32)]
    assert len(sample) >= min(geometry.blocks, 8), f"only {len(blocks)} harvests"
    distinct = len(set(sample))
    assert distinct * 2 >= len(sample), f"harvests kept to {distinct} of {len(sample)} blocks"
    # Every take checks the bump. In a small heap the churn goes on until the
    # descent has come round to a block again and a slot is reused.
    if slots <= 256:
        bench.take_rate = 0.5
        for _ in range(1500):
            if any(gen > 1 for _, _, gen in bench.taken):
                break
            await cycles(bench, 2)
            live = [slot for _, slot, _ in bench.taken if bench.leaf.entry(slot).state == 1]
            if live and bench.random.random() < 0.5:
                bench.stop(bench.random.choice(live))
        bench.take_rate = 0.0
        await cycles(bench, 60)
        check(bench)
        assert any(gen > 1 for _, _, gen in bench.taken), "no slot was reused"


@watchdog.test(WATCHDOG_CYCLES)
async def test_resident_first(dut):
    """A resident block with FREE entries is harvested before any descent."""
    bench = await started(dut, seed=3)
    geometry = bench.geometry
    target = geometry.blocks - 2 if geometry.blocks > 2 else 1
    # handover credits are asked for first, and none comes back here
    await wait_for(bench, lambda: bench.credits == 4)
    # stall the window so that the first request can be steered
    bench.harvest_ready_rate = 0.0
    await cycles(bench, 20)
    bench.requests.clear()
    bench.install(line=geometry.cache_blocks - 1, block=target)
    await cycles(bench, 5)
    bench.harvest_ready_rate = 1.0
    await cycles(bench, 5)
    # the request raised before the notice came from a descent; the next is resident
    resident = [block for _, block in bench.requests[1:3]]
    assert target in resident, f"requests {bench.requests[:4]}, resident block {target}"
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_full_occupancy(dut):
    """Every slot is handed out once at 100% occupancy, FULL holds, a STOP refills."""
    bench = await started(dut, seed=4)
    geometry = bench.geometry
    total = geometry.blocks * geometry.d
    bench.take_rate = 1.0
    await wait_for(bench, lambda: len(bench.taken) == total, limit=40 * total + 2000)
    await cycles(bench, 20)
    slots = check(bench)
    assert sorted(slots) == list(range(total)), "not every slot was handed out once"
    assert int(dut.alloc_order_full.value) == 1
    assert int(dut.alloc_order_stash_valid.value) == 0
    assert all(bench.leaf.entry(s).state != FREE for s in range(total))
    victim = bench.random.randrange(total)
    bench.stop(victim)
    await wait_for(bench, lambda: len(bench.taken) == total + 1, limit=200)
    assert bench.taken[-1][1] == victim and bench.taken[-1][2] == 2
    await cycles(bench, 10)
    assert int(dut.alloc_order_full.value) == 1


@watchdog.test(WATCHDOG_CYCLES)
async def test_quiet_before_enable(dut):
    """No harvest is asked for before ENABLE is first set, and one pulse of it is
    enough to start harvesting."""
    bench = AllocBench(dut, seed=7)
    bench.enable = 0
    await bench.start()
    await bench.wait_init()
    await cycles(bench, 200)
    assert not bench.harvest_asked, f"harvest asked for at cycles {bench.harvest_asked[:4]}"
    bench.enable = 1
    await cycles(bench, 1)
    pulse = bench.cycle
    bench.enable = 0
    bench.take_rate = 0.5
    await wait_for(bench, lambda: bench.taken, limit=500)
    assert bench.harvest_asked and bench.harvest_asked[0] > pulse
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_back_pressure_and_reset(dut):
    """Harvests under window back-pressure, then a reset in mid-traffic."""
    bench = await started(dut, seed=5)
    bench.harvest_ready_rate = 0.3
    bench.take_rate = 0.3
    await cycles(bench, 200)
    check(bench)
    bench.stopped = True
    await Timer(3, unit="ns")
    dut.rst_n.value = 0
    await cycles(bench, 2)
    assert int(dut.alloc_order_stash_valid.value) == 0
    assert int(dut.alloc_order_harvest_valid.value) == 0
    assert int(dut.init_done.value) == 0
    fresh = AllocBench(dut, seed=6)
    await fresh.start(clock=False)
    await fresh.wait_init()
    fresh.take_rate = 1.0
    await cycles(fresh, 100)
    check(fresh)
    assert fresh.taken, "no slot after reset"


# ----------------------------------------------------------------------------
# Fences and sweep reads
# ----------------------------------------------------------------------------

async def quiet(bench, count=12):
    await wait_for(bench, lambda: not bench.counts and not bench.fences and not bench.pending)
    await cycles(bench, count)


@watchdog.test(WATCHDOG_CYCLES)
async def test_fenced_only_free_is_full(dut):
    """With free slots left only in a fenced block, FULL rises and the stash drops
    that block's slots, so a START answers FULL rather than waiting."""
    bench = await started(dut, seed=11)
    geometry = bench.geometry
    d = geometry.d
    target = geometry.blocks // 2
    for slot in range(geometry.blocks * d):
        if slot // d != target:
            bench.occupy(slot, gen=3)
    await quiet(bench)
    await wait_for(bench, lambda: int(dut.alloc_order_stash_valid.value) == 1)
    await cycles(bench, 20)
    assert int(dut.alloc_order_full.value) == 0, "FULL with a block of free slots"
    bench.fence(target)
    await quiet(bench)
    bench.takes_wanted = 1
    await cycles(bench, 20)
    assert not bench.taken, f"slots of the fenced block handed out: {bench.taken}"
    assert int(dut.alloc_order_stash_valid.value) == 0, "stash still offers a slot"
    assert int(dut.alloc_order_full.value) == 1, "FULL not raised with only fenced slots free"
    check(bench)

    # the fence clear recounts the block and its slots come back
    bench.fence_clear(target)
    await wait_for(bench, lambda: bench.taken, limit=200)
    slot = bench.taken[0][1]
    assert slot // d == target, f"slot {slot} outside the cleared block"
    assert int(dut.alloc_order_full.value) == 0
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_fence_drops_stash(dut):
    """A fence notice drops every stash slot of its block, also those of a harvest
    result that arrives in the same cycle, and the other slots stay."""
    bench = await started(dut, seed=12)
    geometry = bench.geometry
    d = geometry.d
    await wait_for(bench, lambda: int(dut.alloc_order_stash_valid.value) == 1)
    await quiet(bench, 30)
    head = bench.formats.stash.unpack(int(dut.alloc_order_stash.value))["slot"] // d
    reserved = [s for s, e in bench.leaf.entries.items() if e.state == 2]
    bench.fence(head)
    await quiet(bench)

    # the next harvest result meets a fence notice of its own block
    bench.fence_on_harvest = True
    bench.take_rate = 1.0
    for _ in range(400):
        if not bench.fence_on_harvest:
            break
        await cycles(bench, 1)
        live = [slot for _, slot, _ in bench.taken
                if bench.leaf.entry(slot).state == 1 and slot // d not in bench.fenced]
        if live and bench.random.random() < 0.2:
            bench.stop(bench.random.choice(live))
    assert not bench.fence_on_harvest, "no harvest result met the fence notice"
    same_cycle = bench.same_cycle_fence
    await cycles(bench, 200)
    bench.take_rate = 0.0
    await quiet(bench)
    fenced_at = bench.fence_cycle[same_cycle]
    late = [(c, slot) for c, slot, _ in bench.taken if slot // d == same_cycle and c > fenced_at]
    assert not late, f"slots of block {same_cycle} fenced with its harvest result taken: {late}"
    assert head not in {slot // d for _, slot, _ in bench.taken}, \
        f"slot of fenced block {head} taken"
    kept = [s for s in reserved if s // d != head]
    handed = {slot for _, slot, _ in bench.taken}
    assert set(kept) <= handed, f"slots of other blocks dropped: {sorted(set(kept) - handed)}"
    assert bench.taken, "no slot handed out after the fence"
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_fence_storm(dut):
    """Fences, fence clears, stops and harvests at random, fence notices in the
    same cycle as count changes. The checker compares every count, and no slot of
    a fenced block is handed out after its notice."""
    bench = await started(dut, seed=13)
    geometry = bench.geometry
    d = geometry.d
    blocks = list(range(min(geometry.blocks, 24)))
    bench.take_rate = 0.5
    for step in range(400):
        await cycles(bench, 1)
        roll = bench.random.random()
        if roll < 0.03:
            block = bench.random.choice(blocks)
            if block not in bench.fenced:
                bench.fence(block)
        elif roll < 0.05 and bench.fenced:
            bench.fence_clear(bench.random.choice(sorted(bench.fenced)))
        elif roll < 0.35 and bench.taken:
            _, slot, _ = bench.taken[bench.random.randrange(len(bench.taken))]
            if bench.leaf.entry(slot).state == 1 and slot // d not in bench.fenced:
                bench.stop(slot)
    bench.take_rate = 0.0
    for block in sorted(bench.fenced):
        bench.fence_clear(block)
    await quiet(bench, 30)
    check(bench)
    assert bench.taken, "no slot handed out"
    assert bench.total_free() >= 0


@watchdog.test(WATCHDOG_CYCLES)
async def test_sweep_reads(dut):
    """Sweep reads of every row answer, in order, which blocks hold fewer than D
    FREE entries or are fenced."""
    bench = await started(dut, seed=14)
    geometry = bench.geometry
    d = geometry.d
    rows = max(1, geometry.blocks // d)
    for slot in range(0, min(geometry.blocks * d, 64 * d), 3 * d + 1):
        bench.occupy(slot)
    fenced = geometry.blocks - 1
    bench.fence(fenced)
    await quiet(bench, 40)
    bench.harvest_ready_rate = 0.0
    await cycles(bench, 20)
    wanted = list(range(min(rows, 16)))
    for row in wanted:
        bench.sweep_read(row)
    await wait_for(bench, lambda: len(bench.sweep_answers) == len(wanted), limit=400)
    await cycles(bench, 5)
    assert len(bench.sweep_answers) == len(wanted), "sweep reads answered more than once"
    for row, (_, used) in zip(wanted, bench.sweep_answers):
        expected = bench.used_bits(row)
        assert used == expected, f"row {row}: used {used:#x}, expected {expected:#x}"
    assert any(used for _, used in bench.sweep_answers), "no block shown in use"
    assert all(a[0] > r[0] for r, a in zip(bench.sweep_reads, bench.sweep_answers))


@watchdog.test(WATCHDOG_CYCLES)
async def test_sweep_reads_under_traffic(dut):
    """Sweep reads compete with descents and count changes and are still served;
    answers after the traffic stops match the leaf."""
    bench = await started(dut, seed=15)
    geometry = bench.geometry
    d = geometry.d
    rows = max(1, geometry.blocks // d)
    bench.take_rate = 0.7
    for step in range(300):
        await cycles(bench, 1)
        if len(bench.sweep_rows) < 2:
            bench.sweep_read(bench.random.randrange(rows))
        if bench.taken and bench.random.random() < 0.3:
            _, slot, _ = bench.taken[bench.random.randrange(len(bench.taken))]
            if bench.leaf.entry(slot).state == 1:
                bench.stop(slot)
    bench.take_rate = 0.0
    await quiet(bench, 30)
    assert len(bench.sweep_answers) == len(bench.sweep_reads) >= 100, \
        f"{len(bench.sweep_reads)} reads, {len(bench.sweep_answers)} answers"
    waits = [b[0] - a[0] for a, b in zip(bench.sweep_reads, bench.sweep_answers)]
    assert max(waits) <= 4, f"answer latency up to {max(waits)}"
    bench.harvest_ready_rate = 0.0
    await cycles(bench, 20)
    start = len(bench.sweep_answers)
    for row in range(min(rows, 8)):
        bench.sweep_read(row)
    await wait_for(bench, lambda: len(bench.sweep_answers) == start + min(rows, 8), limit=200)
    for row, (_, used) in zip(range(min(rows, 8)), bench.sweep_answers[start:]):
        assert used == bench.used_bits(row), f"row {row}: used {used:#x}"
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_fenced_line_skipped(dut):
    """A resident line whose block is fenced is never harvested, although its
    notice shows FREE entries. After the fence clear the block is harvested first."""
    bench = await started(dut, seed=16)
    geometry = bench.geometry
    target = geometry.blocks - 1
    bench.fence(target)
    await quiet(bench)
    bench.install(line=geometry.cache_blocks - 1, block=target)
    bench.take_rate = 0.5
    await cycles(bench, 150)
    asked = [block for _, block in bench.requests]
    assert target not in asked, f"fenced block {target} harvested: {asked[:10]}"
    assert asked, "no harvest at all"
    bench.take_rate = 0.0
    await quiet(bench, 40)
    mark = len(bench.requests)
    bench.fence_clear(target)
    bench.notify_line(target)
    bench.take_rate = 1.0
    await wait_for(bench, lambda: len(bench.requests) > mark + 1, limit=400)
    assert target in [block for _, block in bench.requests[mark:mark + 2]], \
        f"cleared resident block {target} not harvested first: {bench.requests[mark:mark + 3]}"
    bench.take_rate = 0.0
    await cycles(bench, 40)
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_fenced_harvest_silent(dut):
    """A harvest in flight to a block that is then fenced may bring no result.
    The allocator stops waiting for it, so FULL still rises when the only free
    slots are in the fenced block."""
    bench = await started(dut, seed=17)
    geometry = bench.geometry
    d = geometry.d
    target = 1
    for slot in range(geometry.blocks * d):
        if slot // d != target:
            bench.occupy(slot, gen=2)
    bench.harvest_latency = (60, 70)
    bench.silent_fenced = True
    await wait_for(bench, lambda: any(block == target for _, block in bench.requests),
                   limit=geometry.blocks * d + 2000)
    assert any(block == target for _, block in bench.pending), "no harvest of the block in flight"
    bench.fence(target)
    await cycles(bench, 120)
    assert not bench.pending, "harvests still waiting in the leaf stand-in"
    assert int(dut.alloc_order_stash_valid.value) == 0
    assert int(dut.alloc_order_full.value) == 1, "FULL not raised after a silent harvest"
    bench.fence_clear(target)
    bench.harvest_latency = (2, 8)
    bench.takes_wanted = 2
    await wait_for(bench, lambda: len(bench.taken) == 2, limit=400)
    assert all(slot // d == target for _, slot, _ in bench.taken)
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_request_through_clear(dut):
    """A HARVEST request of a block waits at the window while the block is
    fenced and cleared again, as the window holds it while the block's fence
    clear is in the window. Once taken it executes on the open block, so it
    counts as in flight and its slots reach the stash."""
    bench = await started(dut, seed=31)
    geometry = bench.geometry
    d = geometry.d
    target = 1
    spare = [target * d, target * d + 1]
    for slot in range(geometry.blocks * d):
        if slot not in spare:
            bench.occupy(slot, gen=6)
    await wait_for(bench, lambda: not bench.counts, limit=geometry.blocks * d + 1000)
    await wait_for(bench, lambda: bench.held() == len(spare) and bench.credits == HANDOVER_MAX)
    await quiet(bench, 20)

    # a freed slot makes the allocator ask for a harvest of the block, which
    # the window does not take yet
    bench.harvest_ready_rate = 0.0
    bench.stop(target * d + 2)
    await wait_for(bench, lambda: int(dut.alloc_order_harvest_valid.value) == 1, limit=200)
    assert bench.formats.harvest.unpack(int(dut.alloc_order_harvest.value))["block"] == target

    # fence and clear the block while the request waits
    bench.fence(target)
    await quiet(bench, 4)
    bench.fence_clear(target)
    await quiet(bench, 4)
    bench.requests.clear()
    bench.harvest_ready_rate = 1.0
    await wait_for(bench, lambda: any(block == target for _, block in bench.requests), limit=50)
    await quiet(bench, 10)
    assert bench.held() >= HARVEST_TAKE, f"{bench.held()} slots held after the harvest"
    bench.takes_wanted = bench.held()
    await wait_for(bench, lambda: not bench.takes_wanted, limit=400)
    assert all(slot // d == target for _, slot, _ in bench.taken), f"takes {bench.taken}"
    check(bench)


# ----------------------------------------------------------------------------
# Handover
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_handover(dut):
    """Slots handed over by STOPs reach the stash with the generation bumped,
    change no count, and credits stay within HANDOVER_MAX."""
    bench = await started(dut, seed=5)
    geometry = bench.geometry
    block = geometry.blocks - 1
    slots = [block * geometry.d + offset for offset in range(3)]
    for slot in slots:
        bench.occupy(slot, gen=41)
    bench.harvest_ready_rate = 0.0
    await wait_for(bench, lambda: not bench.counts)
    bench.harvest_ready_rate = 1.0
    await wait_for(bench, lambda: bench.credits == 4)
    await cycles(bench, 20)
    assert bench.credits == 4, f"{bench.credits} credits handed out, HANDOVER_MAX is 4"

    bench.hand_over(slots[0])
    bench.hand_over()
    for slot in slots[1:]:
        bench.hand_over(slot)
    await wait_for(bench, lambda: not bench.handovers and not bench.pending and not bench.counts)
    await cycles(bench, 4)
    assert int(dut.root_count_q.value) == bench.total_free(), "a handover changed the free count"

    # the stash also holds harvested slots, so take until every handed slot came back
    bench.take_rate = 1.0
    await wait_for(bench, lambda: set(slots) <= {slot for _, slot, _ in bench.taken})
    bench.take_rate = 0.0
    check(bench)
    for _, slot, gen in bench.taken:
        if slot in slots:
            assert gen == 42, f"slot {slot} handed out with generation {gen}, expected 42"


@watchdog.test(WATCHDOG_CYCLES)
async def test_handover_fenced(dut):
    """A fence drops the handed-over slots of its block from the stash, also one
    that arrives in the same cycle as the fence notice. A STOP of the fenced
    block returns its credit with no slot, and the credits come back in full."""
    bench = await started(dut, seed=18)
    geometry = bench.geometry
    d = geometry.d
    target = geometry.blocks - 1
    slots = [target * d + offset for offset in range(3)]
    for slot in slots:
        bench.occupy(slot, gen=9)
    await wait_for(bench, lambda: not bench.counts)
    await wait_for(bench, lambda: bench.credits == 4)

    # no harvest result may meet the fence notice meant for a handover
    bench.harvest_ready_rate = 0.0
    await wait_for(bench, lambda: not bench.pending)
    await cycles(bench, 20)

    bench.hand_over(slots[0])
    await wait_for(bench, lambda: not bench.handovers)
    await cycles(bench, 4)
    bench.fence_on_harvest = True
    bench.hand_over(slots[1])
    await wait_for(bench, lambda: not bench.fence_on_harvest and not bench.fences)
    assert bench.same_cycle_fence == target
    fenced_at = bench.fence_cycle[target]
    bench.hand_over()
    await wait_for(bench, lambda: not bench.handovers and not bench.pending and not bench.counts)
    await cycles(bench, 10)
    assert int(dut.root_count_q.value) == bench.total_free() - bench.block_free(target), \
        "a handover or the fence left a wrong free count"

    bench.harvest_ready_rate = 1.0
    bench.take_rate = 1.0
    await cycles(bench, 200)
    bench.take_rate = 0.0
    late = [(c, slot) for c, slot, _ in bench.taken if slot // d == target and c > fenced_at]
    assert not late, f"slots of fenced block {target} taken: {late}"
    assert bench.taken, "no slot handed out after the fence"
    await wait_for(bench, lambda: bench.credits == 4, limit=400)
    check(bench)


# ----------------------------------------------------------------------------
# Stash room
# ----------------------------------------------------------------------------

def stash_load(bench):
    """Slots held for the stash, four for every harvest in flight and one for
    every handover credit out."""
    held = sum(1 for e in bench.leaf.entries.values() if e.state == RESERVED)
    return held, held + HARVEST_TAKE * len(bench.pending) + bench.credits


async def watch_stash(bench, record):
    while not bench.stopped:
        await ReadOnly()
        held, load = stash_load(bench)
        if held > STASH_DEPTH or load > STASH_DEPTH:
            record.append(f"cycle {bench.cycle}: {held} slots held, {load} with harvests "
                          f"in flight and credits out")
        await RisingEdge(bench.dut.clk)


@watchdog.test(WATCHDOG_CYCLES)
async def test_stash_room(dut):
    """With the window taking nothing, harvests answered with four slots each
    and the handover credits returned with slots, the stash fills to its depth
    and no further. Every slot held is then handed out, so none was dropped."""
    bench = await started(dut, seed=19)
    geometry = bench.geometry
    d = geometry.d
    block = geometry.blocks - 1
    slots = [block * d + offset for offset in range(HARVEST_TAKE)]
    for slot in slots:
        bench.occupy(slot, gen=20)
    bench.harvest_latency = (20, 30)
    record = []
    cocotb.start_soon(watch_stash(bench, record))
    await wait_for(bench, lambda: not bench.counts)

    for round_number in range(3):
        # stash, harvests in flight and credits all settle
        await wait_for(bench, lambda: bench.credits == HANDOVER_MAX and not bench.pending)
        await cycles(bench, 60)
        assert not bench.pending, "harvest asked for with no room left"

        # every credit comes back with a slot
        for slot in slots:
            bench.hand_over(slot)
        await wait_for(bench, lambda: not bench.handovers)
        await cycles(bench, 60)
        held, _ = stash_load(bench)
        assert held == STASH_DEPTH, f"round {round_number}: {held} slots held"

        # take back the handed slots and empty the stash
        bench.takes_wanted = held
        await wait_for(bench, lambda: not bench.takes_wanted, limit=400)
        assert set(slots) <= {slot for _, slot, _ in bench.taken}, \
            f"round {round_number}: handed slots never taken"

        # free the harvested slots again so the next round fills as well
        for _, slot, _ in bench.taken:
            if slot not in slots and bench.leaf.entry(slot).state == ARMED:
                bench.stop(slot)

    # drain with no refill
    bench.harvest_ready_rate = 0.0
    await wait_for(bench, lambda: not bench.pending)
    bench.take_rate = 1.0
    await cycles(bench, 60)
    bench.take_rate = 0.0
    assert not record, "\n".join(record[:10])
    lost = sorted(s for s, e in bench.leaf.entries.items() if e.state == RESERVED)
    assert not lost, f"slots RESERVED but never handed out: {lost[:16]}"
    assert int(dut.alloc_order_stash_valid.value) == 0
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_resident_handover_order(dut):
    """Handed-over slots of a resident block leave the stash ahead of older ones
    whose line was evicted. Those are kept RESERVED and handed out last, and a
    block installed again is resident again."""
    bench = await started(dut, seed=23)
    bench.transient_lines = False
    geometry = bench.geometry
    evicted, kept = geometry.blocks - 1, geometry.blocks - 2
    evicted_slots = [evicted * geometry.d + offset for offset in (0, 1)]
    kept_slots = [kept * geometry.d + offset for offset in (0, 1)]
    bench.harvest_ready_rate = 0.0
    for slot in evicted_slots + kept_slots:
        bench.occupy(slot, gen=7)
    await wait_for(bench, lambda: not bench.counts)

    # take every credit, then empty the stash of harvested slots
    async def credits_back():
        bench.harvest_ready_rate = 1.0
        await wait_for(bench, lambda: bench.credits == HANDOVER_MAX)
        bench.harvest_ready_rate = 0.0
        await wait_for(bench, lambda: not bench.pending and not bench.counts
                       and bench.deferred is None)
        bench.take_rate = 1.0
        await cycles(bench, 8)
        await wait_for(bench, lambda: not int(dut.alloc_order_stash_valid.value))
        bench.take_rate = 0.0
        bench.taken.clear()

    await credits_back()

    async def drained():
        await wait_for(bench, lambda: not bench.handovers and bench.deferred is None
                       and not bench.notices)
        await cycles(bench, 3)

    # two slots of a block that then leaves the cache, two of one that stays
    for slot in evicted_slots:
        bench.hand_over(slot)
    await drained()
    line = next(l for l, b in bench.lines.items() if b == evicted)
    bench.evict(line)
    await drained()
    for slot in kept_slots:
        bench.hand_over(slot)
    await drained()

    bench.takes_wanted = 4
    await wait_for(bench, lambda: bench.takes_wanted == 0)
    order = [slot for _, slot, _ in bench.taken]
    assert order == kept_slots + evicted_slots, \
        f"stash order {order}, expected {kept_slots + evicted_slots}"
    check(bench)
    await cycles(bench, 4)
    assert int(dut.root_count_q.value) == bench.total_free(), "a kept slot changed the free count"

    # hand the same slots over again, evict and install the old block again
    await credits_back()
    for slot in evicted_slots:
        bench.hand_over(slot)
    await drained()
    line = next(l for l, b in bench.lines.items() if b == evicted)
    bench.evict(line)
    await drained()
    bench.hand_over(kept_slots[0])
    await drained()
    bench.install(line, evicted)
    await drained()
    bench.takes_wanted = 3
    await wait_for(bench, lambda: bench.takes_wanted == 0)
    order = [slot for _, slot, _ in bench.taken]
    assert order == evicted_slots + kept_slots[:1], \
        f"stash order {order}, expected {evicted_slots + kept_slots[:1]}"
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_evicted_handover_room(dut):
    """Every slot is armed, and STOPs hand slots of blocks that then leave the
    cache over until the stash is full of them (12 at D = 4, LEVELS = 2,
    which has four blocks). A resident block then frees two slots. Takes make
    room, once the handover credits that the allocator asks for first are
    out the harvest of the resident block reaches the stash and its slots
    are handed out first, and every handed-over slot is still handed out in
    the end, so no stash room is lost for good."""
    bench = await started(dut, seed=29)
    geometry = bench.geometry
    d = geometry.d
    for slot in range(geometry.blocks * d):
        bench.occupy(slot, gen=11)
    await wait_for(bench, lambda: not bench.counts, limit=geometry.blocks * d + 1000)
    await quiet(bench, 20)
    assert dut_value(bench, "root_count_q") == 0

    # rounds of handed-over slots, each from a block that leaves the cache at
    # once, and none from the last block
    per_round = min(HANDOVER_MAX, d)
    target = min(STASH_DEPTH, (geometry.blocks - 1) * d) // per_round * per_round
    handed = []
    while len(handed) < target:
        await wait_for(bench, lambda: bench.credits >= per_round)
        block = len(handed) // d
        offsets = [offset for offset in range(d)
                   if bench.leaf.entry(block * d + offset).state == ARMED][:per_round]
        for offset in offsets:
            bench.hand_over(block * d + offset)
            handed.append(block * d + offset)
        await wait_for(bench, lambda: not bench.handovers and bench.deferred is None
                       and not bench.notices)
        await cycles(bench, 4)
    bench.harvest_ready_rate = 0.0
    await cycles(bench, 40)
    assert bench.held() == target, f"{bench.held()} slots held, {target} handed over"
    assert not bench.lines, f"lines still resident: {bench.lines}"

    # a resident block frees two slots; with a full stash nothing is asked for
    bench.transient_lines = False
    resident = geometry.blocks - 1
    bench.install(0, resident)
    freed = [resident * d, resident * d + 1]
    for slot in freed:
        bench.stop(slot)
    bench.harvest_asked.clear()
    await quiet(bench, 40)
    if target == STASH_DEPTH:
        assert not bench.harvest_asked, "harvest or credit asked for with a full stash"

    # takes make room one at a time, and they get handed-over slots, the only
    # ones held, until there is room for a harvest beyond the credits out
    bench.requests.clear()
    bench.harvest_ready_rate = 1.0
    early = []
    while not any(block == resident for _, block in bench.requests):
        assert len(early) < len(handed), "no harvest of the resident block with the stash empty"
        bench.takes_wanted = 1
        await wait_for(bench, lambda: not bench.takes_wanted)
        early.append(bench.taken[-1][1])
        await cycles(bench, 3 * geometry.levels + 8)
    assert all(slot in handed for slot in early), f"takes {early}, handed-over slots expected"
    dut._log.info("harvest of resident block %d asked for after %d takes", resident, len(early))

    # the resident block's slots are handed out first
    await quiet(bench, 10)
    bench.taken.clear()
    bench.takes_wanted = len(freed)
    await wait_for(bench, lambda: not bench.takes_wanted)
    first = sorted(slot for _, slot, _ in bench.taken)
    assert first == freed, f"takes {first} after the harvest, resident slots {freed} expected"

    # every slot left is still handed out
    bench.taken.clear()
    bench.take_rate = 1.0
    await cycles(bench, 60)
    bench.take_rate = 0.0
    rest = sorted(slot for _, slot, _ in bench.taken)
    left = sorted(slot for slot in handed if slot not in early)
    assert rest == left, f"takes {rest}, handed-over slots {left} expected"
    lost = sorted(s for s, e in bench.leaf.entries.items() if e.state == RESERVED)
    assert not lost, f"slots RESERVED but never handed out: {lost[:16]}"
    check(bench)


# ----------------------------------------------------------------------------
# Notice stage
# ----------------------------------------------------------------------------

async def settle_five_free(bench):
    """Every slot armed but four of the last block and one of the block before
    it, which all reach the stash. Returns the five free slots."""
    geometry = bench.geometry
    d = geometry.d
    last, before = geometry.blocks - 1, geometry.blocks - 2
    free = [last * d + offset for offset in range(HARVEST_TAKE)] + [before * d]
    for slot in range(geometry.blocks * d):
        if slot not in free:
            bench.occupy(slot, gen=3)
    await wait_for(bench, lambda: not bench.counts, limit=geometry.blocks * d + 1000)
    await wait_for(bench, lambda: bench.held() == len(free) and bench.credits == HANDOVER_MAX)
    await quiet(bench, 30)
    assert int(dut_value(bench, "root_count_q")) == 0
    return free


def dut_value(bench, name):
    return int(getattr(bench.dut, name).value)


@watchdog.test(WATCHDOG_CYCLES)
async def test_stage_meets_last_take(dut):
    """A harvest result, then a handed-over slot, arrive in the cycle a START
    takes the last slot held. FULL stays low while the new slot waits, and the
    slot is handed out next with its generation bumped."""
    bench = await started(dut, seed=31)
    d = bench.geometry.d
    free = await settle_five_free(bench)

    # a STOP frees one slot, whose harvest is held until the last take
    victim = (bench.geometry.blocks - 3) * d + 1
    bench.hold_results = True
    bench.stop(victim)
    await wait_for(bench, lambda: bench.pending)
    bench.release_on_last_take = True
    bench.takes_wanted = len(free)
    await wait_for(bench, lambda: not bench.takes_wanted, limit=400)
    assert not bench.release_on_last_take, "the harvest result did not meet the last take"

    # a second descent may have asked for the same block, which finds nothing
    bench.hold_results = False
    await wait_for(bench, lambda: not bench.pending and not bench.counts, limit=100)
    bench.takes_wanted = 1
    await wait_for(bench, lambda: not bench.takes_wanted, limit=100)
    assert bench.taken[-1][1] == victim and bench.taken[-1][2] == 4, \
        f"harvested slot handed out as {bench.taken[-1]}"
    await cycles(bench, 20)
    assert dut_value(bench, "alloc_order_full") == 1, "FULL not raised with nothing free"

    # a STOP frees one more slot for the stash, and a STOP of another hands
    # its own slot over in the cycle that this one is taken
    spare = (bench.geometry.blocks - 3) * d + 2
    bench.stop(spare)
    await wait_for(bench, lambda: bench.held() == 1 and not bench.counts)
    await quiet(bench, 20)
    handed = (bench.geometry.blocks - 3) * d
    bench.hold_results = True
    bench.hand_over(handed)
    bench.release_on_last_take = True
    bench.takes_wanted = 1
    await wait_for(bench, lambda: not bench.handovers, limit=100)
    assert not bench.release_on_last_take, "the handover did not meet the last take"
    bench.hold_results = False
    assert bench.taken[-1][1] == spare
    bench.takes_wanted = 1
    await wait_for(bench, lambda: not bench.takes_wanted, limit=100)
    assert bench.taken[-1][1] == handed and bench.taken[-1][2] == 4, \
        f"handed-over slot handed out as {bench.taken[-1]}"
    await cycles(bench, 20)
    assert dut_value(bench, "alloc_order_full") == 1
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_stage_meets_fence(dut):
    """A fence notice arrives one cycle after a harvest result of its block, and
    again one cycle after a handed-over slot of its block, while both wait to
    enter the stash. Neither is handed out, and every other slot held is."""
    bench = await started(dut, seed=32)
    d = bench.geometry.d
    await wait_for(bench, lambda: int(dut.alloc_order_stash_valid.value) == 1)
    await quiet(bench, 30)

    bench.fence_after_harvest = True
    bench.take_rate = 1.0
    for _ in range(400):
        if not bench.fence_after_harvest:
            break
        await cycles(bench, 1)
        live = [slot for _, slot, _ in bench.taken
                if bench.leaf.entry(slot).state == ARMED and slot // d not in bench.fenced]
        if live and bench.random.random() < 0.2:
            bench.stop(bench.random.choice(live))
    assert not bench.fence_after_harvest, "no harvest result met the fence"
    await cycles(bench, 4)
    harvested = bench.late_fence
    assert harvested is not None

    # a handed-over slot of another block meets its fence in the same way
    bench.take_rate = 0.0
    await quiet(bench)
    target = next(b for b in range(bench.geometry.blocks - 1, -1, -1)
                  if b not in bench.fenced
                  and any(bench.leaf.entry(s).state == ARMED for _, s, _ in bench.taken
                          if s // d == b))
    handed = next(s for _, s, _ in bench.taken
                  if s // d == target and bench.leaf.entry(s).state == ARMED)
    await wait_for(bench, lambda: bench.credits > 0)
    bench.harvest_ready_rate = 0.0
    await wait_for(bench, lambda: not bench.pending)
    bench.fence_after_harvest = True
    bench.hand_over(handed)
    await wait_for(bench, lambda: not bench.handovers and bench.next_late_fence is None
                   and not bench.fences, limit=100)
    assert bench.late_fence == target

    bench.harvest_ready_rate = 1.0
    bench.take_rate = 1.0
    await cycles(bench, 300)
    bench.take_rate = 0.0
    await quiet(bench)
    for block in (harvested, target):
        fenced_at = bench.fence_cycle[block]
        late = [(c, slot) for c, slot, _ in bench.taken if slot // d == block and c > fenced_at]
        assert not late, f"slots of block {block}, fenced behind its result, taken: {late}"
    bench.take_rate = 1.0
    bench.harvest_ready_rate = 0.0
    await cycles(bench, 60)
    assert bench.held() == 0, "slots of unfenced blocks held but never handed out"
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_stage_at_stash_limit(dut):
    """Three harvest results and four handed-over slots arrive back to back and
    fill the stash to its depth. Nothing more is asked for, nothing is dropped,
    and each slot is handed out once with its generation bumped."""
    bench = await started(dut, seed=33)
    geometry = bench.geometry
    d = geometry.d
    handed = [(geometry.blocks - 1) * d + offset for offset in range(HANDOVER_MAX)]
    for slot in handed:
        bench.occupy(slot, gen=20)
    record = []
    cocotb.start_soon(watch_stash(bench, record))
    bench.hold_results = True
    await wait_for(bench, lambda: not bench.counts)
    await wait_for(bench, lambda: bench.credits == HANDOVER_MAX
                   and len(bench.pending) == (STASH_DEPTH - HANDOVER_MAX) // HARVEST_TAKE)
    await cycles(bench, 30)
    assert len(bench.pending) == (STASH_DEPTH - HANDOVER_MAX) // HARVEST_TAKE

    for slot in handed:
        bench.hand_over(slot)
    bench.hold_results = False
    await wait_for(bench, lambda: not bench.pending and not bench.handovers, limit=100)
    await cycles(bench, 30)
    held = bench.held()
    assert held == STASH_DEPTH, f"{held} slots held"
    assert dut_value(bench, "alloc_order_harvest_valid") == 0, "request beyond the stash room"

    # empty the stash with no refill
    bench.harvest_ready_rate = 0.0
    bench.takes_wanted = held
    await wait_for(bench, lambda: not bench.takes_wanted, limit=400)
    await wait_for(bench, lambda: not bench.pending)
    bench.take_rate = 1.0
    await cycles(bench, 40)
    bench.take_rate = 0.0
    assert not record, "\n".join(record[:10])
    assert bench.held() == 0
    assert set(handed) <= {slot for _, slot, _ in bench.taken}
    for _, slot, gen in bench.taken:
        if slot in handed:
            assert gen == 21, f"slot {slot} handed out with generation {gen}, expected 21"
    check(bench)


@watchdog.test(WATCHDOG_CYCLES)
async def test_full_with_credits_out(dut):
    """At 100% occupancy with every handover credit out, credits that come back
    without a slot (STOPs parked, retried or failed) keep FULL high and bring
    no slot. A STOP that then hands its slot over lowers FULL until the slot is
    taken, and the slot is handed out once with its generation bumped."""
    bench = await started(dut, seed=37)
    total = bench.geometry.blocks * bench.geometry.d
    bench.take_rate = 1.0
    await wait_for(bench, lambda: len(bench.taken) == total, limit=40 * total + 2000)
    await wait_for(bench, lambda: bench.credits == HANDOVER_MAX, limit=200)
    await cycles(bench, 20)
    assert dut_value(bench, "alloc_order_full") == 1, "FULL not raised at 100% occupancy"

    # credits return empty and go out again
    for _ in range(3 * HANDOVER_MAX):
        bench.hand_over()
        await wait_for(bench, lambda: not bench.handovers, limit=100)
        await wait_for(bench, lambda: bench.credits == HANDOVER_MAX, limit=100)
    await cycles(bench, 10)
    assert len(bench.taken) == total, "a slot was handed out with none free or held"
    assert dut_value(bench, "alloc_order_full") == 1

    # one slot handed over
    victim = bench.random.randrange(total)
    gen = bench.leaf.entry(victim).gen
    bench.hand_over(victim)
    await wait_for(bench, lambda: len(bench.taken) == total + 1, limit=100)
    assert bench.taken[-1][1] == victim, f"slot {bench.taken[-1][1]} handed out, expected {victim}"
    assert bench.taken[-1][2] == (gen + 1) & GEN_MASK
    await cycles(bench, 10)
    assert dut_value(bench, "alloc_order_full") == 1
    assert bench.credits == HANDOVER_MAX
    check(bench)
