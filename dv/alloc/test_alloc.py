# ============================================================================
# test_alloc.py
# Directed tests of the allocator
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge, Timer

from alloc_bench import AllocBench
from order_model import FREE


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

@cocotb.test()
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


@cocotb.test()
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
    blocks = [block for _, block in bench.requests]
    sample = blocks[: min(len(blocks), geometry.blocks, 32)]
    assert len(sample) >= min(geometry.blocks, 8), f"only {len(blocks)} harvests"
    distinct = len(set(sample))
    assert distinct * 2 >= len(sample), f"harvests kept to {distinct} of {len(sample)} blocks"
    # every take checks the bump; reuse itself is only certain in a small heap
    if slots <= 256:
        assert any(gen > 1 for _, _, gen in bench.taken), "no slot was reused"


@cocotb.test()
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


@cocotb.test()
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


@cocotb.test()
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


@cocotb.test()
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


@cocotb.test()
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
