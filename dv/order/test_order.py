# ============================================================================
# test_order.py
# Directed tests of the operation window
# ============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from order_bench import Command, OrderBench
from order_model import (OP_EXPIRE, OP_FENCE_CLEAR, OP_REBUILD, OP_RESTART, OP_STOP, OP_SWEEP,
                         OPC_RESTART, OPC_START, OPC_STOP, RES_PARKED, RES_RETRY, RESERVED,
                         ST_FENCED, ST_FULL, ST_OK, ST_STALE, WIN_COMMAND, WIN_EXPIRE, handle_of)
import watchdog

WATCHDOG_CYCLES = 200_000


async def cycles(bench, count):
    for _ in range(count):
        await RisingEdge(bench.dut.clk)


async def wait_for(bench, condition, limit=2000):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(bench.dut.clk)
    raise AssertionError("condition not reached")


def slot_in(bench, block, offset):
    return block * bench.geometry.d + offset


# ----------------------------------------------------------------------------
# Per-block order
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_block_order_with_parks(dut):
    """Commands on a few blocks that miss, park, replay and retry keep block order."""
    bench = OrderBench(dut, seed=3)
    resp = bench.responder
    resp.resident = set()
    resp.mshrs = 2
    resp.fill_latency = (5, 30)
    resp.evict_rate = 0.05
    resp.ready_rate = 0.7
    await bench.start()

    blocks = [0, 1, 2, bench.geometry.blocks - 1]
    timers = []
    for index, block in enumerate(blocks):
        for offset in range(min(4, bench.geometry.d)):
            slot = slot_in(bench, block, offset)
            bench.arm(slot, gen=index + 1, owner=offset, deadline=1000 + slot)
            timers.append((slot, index + 1, offset))
    for step in range(300):
        slot, gen, owner = bench.random.choice(timers)
        kind = bench.random.choice([OPC_STOP, OPC_RESTART, OPC_RESTART])
        wrong_owner = bench.random.random() < 0.1
        bench.send(Command(kind, slot=slot, gen=gen, owner=owner ^ wrong_owner,
                           deadline=2000 + step, port=step % bench.geometry.ports))
    await bench.drain()
    bench.check()
    assert any(op["replay"] for op in bench.issue_log), "no replay was issued"


@watchdog.test(WATCHDOG_CYCLES)
async def test_retry_under_backpressure(dut):
    """A retried operation is never overtaken by a younger one of its block that
    waited in the issue register while the leaf cache held ready low."""
    bench = OrderBench(dut, seed=27)
    resp = bench.responder
    block = 2 % bench.geometry.blocks
    resp.resident.discard(block)
    resp.mshrs = 0
    resp.ready_rate = 0.3
    await bench.start()

    timers = []
    for offset in range(min(4, bench.geometry.d)):
        slot = slot_in(bench, block, offset)
        bench.arm(slot, gen=2, owner=offset, deadline=700 + offset)
        timers.append((slot, offset))
    other = slot_in(bench, 1, 0)
    bench.arm(other, gen=2, owner=0, deadline=800)
    for step in range(40):
        slot, owner = timers[step % len(timers)]
        opcode = OPC_STOP if step % 5 == 4 else OPC_RESTART
        bench.send(Command(opcode, slot=slot, gen=2, owner=owner, deadline=900 + step,
                           port=step % bench.geometry.ports))
        if step % 3 == 0:
            bench.send(Command(OPC_RESTART, slot=other, gen=2, owner=0, deadline=950 + step,
                               port=(step + 1) % bench.geometry.ports))
    await cycles(bench, 150)
    assert resp.retries >= 5, f"only {resp.retries} retries"
    resp.mshrs = 2
    await bench.drain()
    bench.check()


@watchdog.test(WATCHDOG_CYCLES)
async def test_issue_rate(dut):
    """Operations of different blocks issue in consecutive cycles, and those of
    one block at least every other cycle, without waiting for results, while
    the leaf cache answers none of them RES_PARKED or RES_RETRY."""
    bench = OrderBench(dut, seed=29)
    bench.responder.latency = (3, 3)
    await bench.start()
    count = min(8, bench.geometry.blocks)
    spread = [Command(OPC_STOP, slot=slot_in(bench, block, 0), gen=1, owner=0,
                      port=block % bench.geometry.ports) for block in range(count)]
    same = [Command(OPC_STOP, slot=slot_in(bench, 0, 1 + k % (bench.geometry.d - 1)), gen=1,
                    owner=0, port=k % bench.geometry.ports) for k in range(4)]
    for group in (spread, same):
        bench.ops_held = True
        first = len(bench.issue_log)
        for command in group:
            bench.send(command)
        await wait_for(bench, lambda: group[-1].accept_cycle is not None)
        await cycles(bench, 4)
        bench.ops_held = False
        await bench.drain()
        bench.check()
        issued = [op["cycle"] for op in bench.issue_log[first:]]
        gaps = [later - earlier for earlier, later in zip(issued, issued[1:])]
        assert len(issued) == len(group), issued
        limit = 1 if group is spread else 2
        assert all(gap <= limit for gap in gaps), f"issued at {issued}"


# ----------------------------------------------------------------------------
# Stop and restart against expiry
# ----------------------------------------------------------------------------

async def expire_race(bench, opcode, command_first, same_cycle):
    block = 3 % bench.geometry.blocks
    slot = slot_in(bench, block, 1)
    bench.arm(slot, gen=7, owner=2, deadline=500)
    command = Command(opcode, slot=slot, gen=7, owner=2, deadline=900)
    bench.ops_held = True
    if same_cycle:
        bench.expires.append((block, 500))
        bench.send(command)
    elif command_first:
        bench.send(command)
        await wait_for(bench, lambda: command.accept_cycle is not None)
        bench.expires.append((block, 500))
    else:
        bench.expires.append((block, 500))
        await wait_for(bench, lambda: not bench.expires)
        bench.send(command)
    await cycles(bench, 4)
    bench.ops_held = False
    await bench.drain()
    bench.check()
    return command


@watchdog.test(WATCHDOG_CYCLES)
async def test_expire_against_stop_and_restart(dut):
    """EXPIRE meets STOP or RESTART in one cycle and in either order, on a hit and
    on a miss."""
    first = True
    cases = [(opcode, miss, same_cycle, command_first, want)
             for opcode in (OPC_STOP, OPC_RESTART) for miss in (False, True)
             for same_cycle, command_first, want in ((True, False, ST_STALE),
                                                     (False, True, ST_OK),
                                                     (False, False, ST_STALE))]
    for opcode, miss, same_cycle, command_first, want in cases:
        bench = OrderBench(dut, seed=5)
        if miss:
            bench.responder.resident = set()
        await bench.start(clock=first)
        first = False
        command = await expire_race(bench, opcode, command_first, same_cycle)
        assert command.completion[0] == want, \
            f"opcode {opcode}, miss {miss}, same cycle {same_cycle}: status {command.completion[0]:#x}"
        fired = len(bench.responder.leaf.events)
        assert fired == (1 if want == ST_STALE else 0), f"{fired} events"
        bench.stopped = True
        await cycles(bench, 2)


@watchdog.test(WATCHDOG_CYCLES)
async def test_restart_expire_restart(dut):
    """RESTART, EXPIRE, RESTART on one block never merge across the EXPIRE."""
    bench = OrderBench(dut, seed=7)
    await bench.start()
    block = 1
    slot = slot_in(bench, block, 0)
    bench.arm(slot, gen=3, owner=1, deadline=100)
    bench.ops_held = True
    plugs = bench.plug()
    first = bench.send(Command(OPC_RESTART, slot=slot, gen=3, owner=1, deadline=150))
    await wait_for(bench, lambda: first.accept_cycle is not None)
    bench.expires.append((block, 150))
    await wait_for(bench, lambda: not bench.expires)
    second = bench.send(Command(OPC_RESTART, slot=slot, gen=3, owner=1, deadline=300))
    await wait_for(bench, lambda: second.accept_cycle is not None)
    await cycles(bench, 4)
    assert not bench.retired, "a RESTART merged across an EXPIRE"
    bench.ops_held = False
    await bench.drain()
    bench.check()
    kinds = [op["kind"] for op in bench.issue_log[len(plugs):]]
    assert kinds == [OP_RESTART, OP_EXPIRE, OP_RESTART], kinds
    assert first.completion[0] == ST_OK and second.completion[0] == ST_STALE


@watchdog.test(WATCHDOG_CYCLES)
async def test_restart_expire_restart_same_cycle(dut):
    """An EXPIRE entering with the younger RESTART sits between the two RESTARTs."""
    bench = OrderBench(dut, seed=8)
    await bench.start()
    block = 1
    slot = slot_in(bench, block, 1)
    bench.arm(slot, gen=4, owner=2, deadline=100)
    bench.ops_held = True
    bench.plug()
    first = bench.send(Command(OPC_RESTART, slot=slot, gen=4, owner=2, deadline=150))
    await wait_for(bench, lambda: first.accept_cycle is not None)
    await cycles(bench, 2)
    second = Command(OPC_RESTART, slot=slot, gen=4, owner=2, deadline=300)
    bench.expires.append((block, 150))
    bench.send(second)
    await wait_for(bench, lambda: second.accept_cycle is not None)
    await cycles(bench, 4)
    assert not bench.retired, "a RESTART merged across an EXPIRE of the same cycle"
    bench.ops_held = False
    await bench.drain()
    bench.check()
    assert first.completion[0] == ST_OK and second.completion[0] == ST_STALE
    assert len(bench.responder.leaf.events) == 1


# ----------------------------------------------------------------------------
# RESTART coalescing
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_restart_merge(dut):
    """Adjacent RESTARTs merge: one leaf write, two completions, the older gate retired."""
    bench = OrderBench(dut, seed=9)
    await bench.start()
    block = 2 % bench.geometry.blocks
    slot = slot_in(bench, block, 2)
    bench.arm(slot, gen=9, owner=4, deadline=1000)
    bench.ops_held = True
    bench.plug()

    # the younger deadline is earlier, and the gate must keep it
    older = bench.send(Command(OPC_RESTART, slot=slot, gen=9, owner=4, deadline=800, port=0))
    younger = bench.send(Command(OPC_RESTART, slot=slot, gen=9, owner=4, deadline=600,
                                 port=1 % bench.geometry.ports))
    await wait_for(bench, lambda: younger.accept_cycle is not None)
    await cycles(bench, 4)
    assert [gate for _, gate in bench.retired] == [older.gate_id], bench.retired
    bench.ops_held = False
    await bench.drain()
    bench.check()
    restarts = [op for op in bench.issue_log if op["kind"] == OP_RESTART]
    assert len(restarts) == 1, restarts
    assert restarts[0]["deadline"] == 600 and restarts[0]["gate_id"] == younger.gate_id
    assert older.completion == younger.completion == (ST_OK, handle_of(9, slot))
    cycles_seen = {bench.cpl_cycles[(c.port, c.rob)] for c in (older, younger)}
    assert len(cycles_seen) == 2, "two completions in one cycle"
    assert bench.responder.leaf.entry(slot).deadline == 600


@watchdog.test(WATCHDOG_CYCLES)
async def test_restart_no_merge(dut):
    """RESTARTs of another handle, another owner or with an operation between stay apart."""
    bench = OrderBench(dut, seed=11)
    await bench.start()
    block = 1
    first_slot = slot_in(bench, block, 0)
    other_slot = slot_in(bench, block, 1)
    bench.arm(first_slot, gen=1, owner=1, deadline=100)
    bench.arm(other_slot, gen=1, owner=1, deadline=100)
    bench.ops_held = True
    plugs = bench.plug()
    plan = [
        Command(OPC_RESTART, slot=first_slot, gen=1, owner=1, deadline=200),
        Command(OPC_RESTART, slot=other_slot, gen=1, owner=1, deadline=210),
        Command(OPC_RESTART, slot=other_slot, gen=1, owner=2, deadline=220),
        Command(OPC_STOP, slot=first_slot, gen=1, owner=3),
        Command(OPC_RESTART, slot=first_slot, gen=1, owner=1, deadline=230),
        Command(OPC_RESTART, slot=first_slot, gen=2, owner=1, deadline=240),
    ]
    for command in plan:
        bench.send(command)
    await wait_for(bench, lambda: plan[-1].accept_cycle is not None)
    await cycles(bench, 4)
    assert not bench.retired, bench.retired
    bench.ops_held = False
    await bench.drain()
    bench.check()
    assert len(bench.issue_log) == len(plan) + len(plugs)


@watchdog.test(WATCHDOG_CYCLES)
async def test_merge_chain(dut):
    """Three adjacent RESTARTs: the first pair merges, the third stays apart."""
    bench = OrderBench(dut, seed=13)
    await bench.start()
    slot = slot_in(bench, 0, 3 % bench.geometry.d)
    bench.arm(slot, gen=5, owner=0, deadline=50)
    bench.ops_held = True
    bench.plug()
    plan = [bench.send(Command(OPC_RESTART, slot=slot, gen=5, owner=0, deadline=60 + k))
            for k in range(3)]
    await wait_for(bench, lambda: plan[-1].accept_cycle is not None)
    await cycles(bench, 4)
    bench.ops_held = False
    await bench.drain()
    bench.check()
    assert [gate for _, gate in bench.retired] == [plan[0].gate_id]
    assert all(c.completion[0] == ST_OK for c in plan)
    assert bench.responder.leaf.entry(slot).deadline == 62


# ----------------------------------------------------------------------------
# Full window
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_window_full_of_starts(dut):
    """STARTs waiting for slots fill the window, and HARVEST and EXPIRE still enter."""
    bench = OrderBench(dut, seed=15)
    await bench.start()
    starts = [bench.send(Command(OPC_START, owner=1, deadline=5000 + k, tag=k,
                                 port=k % bench.geometry.ports)) for k in range(70)]
    await wait_for(bench, lambda: len(bench.accepted) == WIN_COMMAND)
    await cycles(bench, 10)
    assert len(bench.accepted) == WIN_COMMAND, "more commands than command entries"
    assert int(dut.order_ingress_cmd_ready.value) == 0
    bench.harvests.append(4 % bench.geometry.blocks)
    bench.expires.append((5 % bench.geometry.blocks, 77))
    await wait_for(bench, lambda: not bench.harvests and not bench.expires, limit=50)
    await cycles(bench, 20)
    assert any(op["kind"] == 4 for op in bench.issue_log), "HARVEST was not issued"
    # slots for as many as the heap holds, FULL for the rest
    slots = min(70, bench.geometry.blocks * bench.geometry.d)
    for k in range(slots):
        bench.free_slot(k, gen=k)
    await wait_for(bench, lambda: not bench.stash, limit=500)
    await cycles(bench, 20)
    bench.full = 1
    await bench.drain()
    bench.check()
    assert sum(s.completion[0] == ST_OK for s in starts) == slots


@watchdog.test(WATCHDOG_CYCLES)
async def test_starts_full(dut):
    """With the stash empty and no free slot, waiting STARTs complete FULL and retire."""
    bench = OrderBench(dut, seed=17)
    await bench.start()
    starts = [bench.send(Command(OPC_START, owner=2, deadline=900 + k)) for k in range(6)]
    await wait_for(bench, lambda: len(bench.accepted) == 6)
    await cycles(bench, 5)
    assert all(s.completion is None for s in starts), "START answered before FULL"
    bench.full = 1
    await bench.drain()
    bench.check()
    assert all(s.completion == (ST_FULL, 0) for s in starts)
    assert sorted(g for _, g in bench.retired) == sorted(s.gate_id for s in starts)


# ----------------------------------------------------------------------------
# Fences and fence clear
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_fence_clear_order(dut):
    """STOP, FENCE_CLEAR, STOP on one fenced block: the first answers FENCED, the
    clear runs in block order and delivers the timer LOST, the second answers STALE."""
    bench = OrderBench(dut, seed=31)
    await bench.start()
    block = 1 % bench.geometry.blocks
    slot = slot_in(bench, block, 2)
    other = slot_in(bench, block, 3)
    bench.arm(slot, gen=5, owner=1, deadline=300)
    bench.arm(other, gen=6, owner=2, deadline=310)
    bench.fence(block)
    first = bench.send(Command(OPC_STOP, slot=slot, gen=5, owner=1))
    restart = bench.send(Command(OPC_RESTART, slot=other, gen=6, owner=2, deadline=999))
    await wait_for(bench, lambda: len(bench.accepted) == 2)
    bench.fence_clears.append(block)
    await wait_for(bench, lambda: not bench.fence_clears, limit=50)
    second = bench.send(Command(OPC_STOP, slot=slot, gen=5, owner=1))
    await bench.drain()
    bench.check()
    assert first.completion == (ST_FENCED, handle_of(5, slot))
    assert restart.completion == (ST_FENCED, handle_of(6, other))
    assert second.completion == (ST_STALE, handle_of(5, slot))
    kinds = [op["kind"] for op in bench.issue_log if op["block"] == block]
    assert kinds == [1, 2, OP_FENCE_CLEAR, 1], f"block order {kinds}"
    assert sorted(bench.responder.leaf.lost) == [(slot, 5, 300), (other, 6, 310)]


@watchdog.test(WATCHDOG_CYCLES)
async def test_fence_entry_held(dut):
    """A full window still admits a fence clear into its held entry. Commands never
    take that entry, and a second fence clear waits until the first has run."""
    bench = OrderBench(dut, seed=33)
    await bench.start()
    block = 2 % bench.geometry.blocks
    bench.fence(block)
    bench.ops_held = True
    bench.plug()
    ports = bench.geometry.ports
    for k in range(70):
        slot = slot_in(bench, k % bench.geometry.blocks, k % bench.geometry.d)
        bench.send(Command(OPC_STOP, slot=slot, gen=1, owner=0, port=k % ports))
    await wait_for(bench, lambda: len(bench.accepted) == WIN_COMMAND)
    await cycles(bench, 10)
    assert len(bench.accepted) == WIN_COMMAND, f"{len(bench.accepted)} commands in the window"
    assert int(dut.order_csr_fence_ready.value) == 1, "held fence entry not free"
    bench.fence_clears.extend([block, block])
    await wait_for(bench, lambda: len(bench.fence_clears) == 1, limit=20)
    await cycles(bench, 20)
    assert len(bench.fence_clears) == 1, "second fence clear admitted while the first waits"
    assert int(dut.order_csr_fence_ready.value) == 0
    bench.ops_held = False
    await bench.drain(limit=40000)
    bench.check()
    clears = [op for op in bench.issue_log if op["kind"] == OP_FENCE_CLEAR]
    assert len(clears) == 2 and all(op["block"] == block for op in clears)


@watchdog.test(WATCHDOG_CYCLES)
async def test_fenced_start_completes(dut):
    """A START whose slot lies in a fenced block completes OK at window entry, and
    its leaf write goes to the leaf cache, which turns it into a LOST event."""
    bench = OrderBench(dut, seed=35)
    await bench.start()
    block = 3 % bench.geometry.blocks
    slot = slot_in(bench, block, 1)
    bench.free_slot(slot, gen=9)
    bench.fence(block)
    start = bench.send(Command(OPC_START, owner=4, deadline=1234, tag=7))
    await bench.drain()
    bench.check()
    assert start.completion == (ST_OK, handle_of(10, slot))
    assert bench.responder.leaf.lost == [(slot, 10, 1234)]
    assert any(op["kind"] == 0 and op["block"] == block for op in bench.issue_log)


async def harvest_after_clear(dut, fence_held, limit=2000):
    """Wait for the next HARVEST handshake and fail if the held fence clear
    entry is valid in its cycle."""
    for _ in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        clear_in = (int(dut.valid_q.value) >> fence_held) & 1
        harvest_in = int(dut.alloc_order_harvest_valid.value) \
            and int(dut.order_alloc_harvest_ready.value)
        assert not (clear_in and harvest_in), "HARVEST entered behind the fence clear of its block"
        if harvest_in:
            return
    raise AssertionError(f"HARVEST not taken within {limit} cycles")


@watchdog.test(WATCHDOG_CYCLES)
async def test_clear_harvest_start(dut):
    """A fence clear, a HARVEST and a START of one block are offered in that
    order while the stash still offers a slot of the block, as in the cycles
    before the allocator's fence notice. The START takes the slot behind the
    clear, which frees it. The HARVEST must wait until the clear has left the
    window, so it cannot reserve that slot again for the stash ahead of the
    START's leaf write. Every slot that the HARVEST reserved must still be
    RESERVED at the end and none may be the START's."""
    bench = OrderBench(dut, seed=39)
    block = 1 % bench.geometry.blocks
    bench.responder.resident.discard(block)
    bench.responder.fill_latency = (30, 30)
    await bench.start()
    fence_held = len(dut.valid_q) - 1
    slot = slot_in(bench, block, 2)
    bench.free_slot(slot, gen=7)
    bench.fence(block)

    bench.fence_clears.append(block)
    await wait_for(bench, lambda: not bench.fence_clears, limit=20)
    watch = cocotb.start_soon(harvest_after_clear(dut, fence_held))
    bench.harvests.append(block)
    start = bench.send(Command(OPC_START, owner=3, deadline=777, tag=5))
    await wait_for(bench, lambda: start.accept_cycle is not None, limit=20)
    await cycles(bench, 4)

    # the fence notice drops the block's other slots
    bench.stash = type(bench.stash)(item for item in bench.stash
                                    if item[0] // bench.geometry.d != block)
    await watch
    await bench.drain()
    bench.check()
    assert start.completion == (ST_OK, handle_of(8, slot)), \
        f"START answered {start.completion}, slot {slot:#x} expected"
    harvested = [item for _, slots in bench.harvested for item in slots]
    assert harvested and all(item[0] != slot for item in harvested), \
        f"HARVEST reserved {harvested}, START slot {slot:#x}"
    for item in harvested:
        entry = bench.responder.leaf.entry(item[0])
        assert entry.state == RESERVED, \
            f"slot {item[0]:#x} reserved for the stash is in state {entry.state}"


# ----------------------------------------------------------------------------
# Sweeps
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_sweep_limit_and_done(dut):
    """At most four sweep operations sit in the window. Each completes once on
    the done port with the freed count, and fenced for a fenced block."""
    bench = OrderBench(dut, seed=37)
    await bench.start()
    blocks = bench.geometry.blocks
    for block in range(min(blocks, 6)):
        for offset in range(bench.geometry.d):
            if offset % 3 == 0:
                bench.arm(slot_in(bench, block, offset), gen=1, owner=offset % 2, deadline=50)
    fenced = 5 % blocks
    bench.fence(fenced)
    bench.ops_held = True
    bench.plug()
    for block in range(6):
        bench.sweeps.append((OP_SWEEP if block % 3 else OP_REBUILD, block % blocks, 0))
    await cycles(bench, 30)
    assert len(bench.sweeps) == 2, f"{6 - len(bench.sweeps)} sweep operations admitted"
    assert bench.sweeps_accepted == 4
    assert int(dut.order_sweep_op_ready.value) == 0
    bench.ops_held = False
    await bench.drain()
    bench.check()
    assert len(bench.sweep_done) == 6
    assert (1, 0) in bench.sweep_done, "fenced block not reported"
    assert any(freed > 0 for _, freed in bench.sweep_done), "no ARMED entry freed"


@watchdog.test(WATCHDOG_CYCLES)
async def test_sweep_block_order(dut):
    """A sweep is ordered with the commands of its block: a STOP before it stops
    the timer, a STOP after it finds the slot freed and answers STALE."""
    bench = OrderBench(dut, seed=39)
    await bench.start()
    block = 2 % bench.geometry.blocks
    early, late = slot_in(bench, block, 0), slot_in(bench, block, 1)
    bench.arm(early, gen=3, owner=6, deadline=70)
    bench.arm(late, gen=3, owner=6, deadline=71)
    bench.responder.resident.discard(block)
    first = bench.send(Command(OPC_STOP, slot=early, gen=3, owner=6))
    await wait_for(bench, lambda: len(bench.accepted) == 1)
    bench.sweeps.append((OP_SWEEP, block, 6))
    await wait_for(bench, lambda: not bench.sweeps, limit=50)
    second = bench.send(Command(OPC_STOP, slot=late, gen=3, owner=6))
    await bench.drain()
    bench.check()
    assert first.completion == (ST_OK, handle_of(3, early))
    assert second.completion == (ST_STALE, handle_of(3, late))
    assert bench.sweep_done == [(0, 1)]
    kinds = [op["kind"] for op in bench.issue_log if op["block"] == block and not op["replay"]]
    assert kinds[-2:] == [OP_SWEEP, 1] or kinds == [1, OP_SWEEP, 1], f"block order {kinds}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_sweep_and_commands_share(dut):
    """A steady sweep stream and a steady command stream both progress, and an
    EXPIRE still enters while sweeps fill their share."""
    bench = OrderBench(dut, seed=41)
    bench.responder.ready_rate = 0.5
    await bench.start()
    blocks = bench.geometry.blocks
    ports = bench.geometry.ports
    for k in range(120):
        slot = slot_in(bench, k % blocks, k % bench.geometry.d)
        bench.send(Command(OPC_STOP, slot=slot, gen=1, owner=0, port=k % ports))
        bench.sweeps.append((OP_REBUILD, (k * 7) % blocks, 0))
    await cycles(bench, 60)
    assert 10 <= bench.sweeps_accepted and 10 <= len(bench.accepted), \
        f"{bench.sweeps_accepted} sweeps and {len(bench.accepted)} commands in 60 cycles"
    bench.expires.append((1 % blocks, 5))
    await wait_for(bench, lambda: not bench.expires, limit=20)
    await bench.drain(limit=40000)
    bench.check()
    assert len(bench.sweep_done) == 120


# ----------------------------------------------------------------------------
# Random streams
# ----------------------------------------------------------------------------

async def random_stream(bench, count, blocks):
    geometry = bench.geometry
    live = []
    slots = [b * geometry.d + o for b in blocks for o in range(geometry.d)]
    for index, slot in enumerate(slots[: len(slots) // 2]):
        bench.arm(slot, gen=1, owner=index % 4, deadline=10 + index % 8)
        live.append((slot, 1, index % 4))
    for index, slot in enumerate(slots[len(slots) // 2:]):
        bench.free_slot(slot, gen=index % 3)
    bench.auto_stash = True
    for step in range(count):
        roll = bench.random.random()
        if roll < 0.05:
            bench.expires.append((bench.random.choice(blocks), 10 + bench.random.randrange(8)))
        elif roll < 0.08:
            bench.harvests.append(bench.random.choice(blocks))
        elif roll < 0.3:
            bench.send(Command(OPC_START, owner=bench.random.randrange(4),
                               deadline=10 + bench.random.randrange(8),
                               port=bench.random.randrange(geometry.ports)))
        else:
            slot, gen, owner = bench.random.choice(live)
            opcode = OPC_STOP if roll < 0.5 else OPC_RESTART
            bench.send(Command(opcode, slot=slot, gen=gen, owner=owner,
                               deadline=10 + bench.random.randrange(8),
                               port=bench.random.randrange(geometry.ports)))
        if step % 8 == 0:
            await RisingEdge(bench.dut.clk)
    try:
        await wait_for(bench, lambda: not bench.commands, limit=20000)
    except AssertionError:
        bench.check()
        raise


@watchdog.test(WATCHDOG_CYCLES)
async def test_random_hits(dut):
    """Random commands, expiries and harvests with back-pressure and no misses."""
    bench = OrderBench(dut, seed=19)
    bench.responder.ready_rate = 0.6
    await bench.start()
    blocks = list(range(min(4, bench.geometry.blocks)))
    await random_stream(bench, 600, blocks)
    await bench.drain()
    bench.check()


@watchdog.test(WATCHDOG_CYCLES)
async def test_random_misses(dut):
    """Random commands on blocks that miss, park, fill and retry."""
    bench = OrderBench(dut, seed=21)
    resp = bench.responder
    resp.resident = set()
    resp.miss_rate = 0.02
    resp.evict_rate = 0.1
    resp.mshrs = 2
    resp.ready_rate = 0.8
    await bench.start()
    blocks = list(range(min(6, bench.geometry.blocks)))
    await random_stream(bench, 600, blocks)
    await bench.drain(limit=40000)
    bench.check()
    assert any(op["replay"] for op in bench.issue_log)


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_in_traffic(dut):
    """A reset in mid-traffic empties the window, and a command in the first cycle works."""
    bench = OrderBench(dut, seed=23)
    bench.responder.resident = set()
    await bench.start()
    await random_stream(bench, 100, [0, 1])
    await cycles(bench, 37)
    bench.stopped = True
    await Timer(3, unit="ns")
    dut.rst_n.value = 0
    await cycles(bench, 2)
    assert int(dut.order_lcache_op_valid.value) == 0
    assert int(dut.order_ingress_cpl_valid.value) == 0

    fresh = OrderBench(dut, seed=25)
    slot = slot_in(fresh, 1, 1)
    fresh.arm(slot, gen=2, owner=0, deadline=40)
    stop = fresh.send(Command(OPC_STOP, slot=slot, gen=2, owner=0))
    await fresh.start(clock=False)
    await fresh.drain()
    fresh.check()
    assert stop.completion == (ST_OK, handle_of(2, slot))
    assert stop.accept_cycle == 1, f"first command accepted in cycle {stop.accept_cycle}"


# ----------------------------------------------------------------------------
# Handover credits
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_handover_credits(dut):
    """The window holds at most HANDOVER_MAX credits and attaches one to each
    STOP it issues while it holds any, and to nothing else."""
    bench = OrderBench(dut, seed=9)
    resp = bench.responder
    resp.miss_rate = 0.3
    resp.fill_latency = (5, 20)
    await bench.start()

    bench.credit_offers = 6
    await wait_for(bench, lambda: bench.credits_held == 4)
    await cycles(bench, 10)
    assert bench.credits_held == 4 and bench.credit_offers == 2, "window took a fifth credit"

    timers = []
    for block in range(min(8, bench.geometry.blocks)):
        slot = slot_in(bench, block, 1)
        bench.arm(slot, gen=3, owner=2, deadline=500 + block)
        timers.append(slot)
    for number, slot in enumerate(timers):
        bench.send(Command(OPC_RESTART, slot=slot, gen=3, owner=2, deadline=900 + number,
                           port=number % bench.geometry.ports))
        bench.send(Command(OPC_STOP, slot=slot, gen=3, owner=2, port=number % bench.geometry.ports))
    await bench.drain()
    bench.check()
    stops = [op for op in bench.issue_log if op["kind"] == OP_STOP]
    handed = [op for op in bench.issue_log if op["handover"]]
    assert len(stops) >= 6
    assert len(handed) == 6, f"{len(handed)} issues carried a credit, 6 were given"
    assert bench.credits_held == 0 and bench.credit_offers == 0


# ----------------------------------------------------------------------------
# Operations of one block in flight together
# ----------------------------------------------------------------------------

def issues_of(bench, win):
    return [op["cycle"] for op in bench.issue_log if op["win"] == win]


def results_of(bench, win):
    return [(cycle, result) for cycle, w, result in bench.responder.result_log if w == win]


def issued_entry(bench, kind, block, nth=0):
    ops = [op for op in bench.issue_log if op["kind"] == kind and op["block"] == block]
    return ops[nth]


@watchdog.test(WATCHDOG_CYCLES)
async def test_follow_parked(dut):
    """A younger operation sent after an older one of its block was parked
    waits for the fill notice and issues after the older one's replay."""
    bench = OrderBench(dut, seed=41)
    resp = bench.responder
    block = 3 % bench.geometry.blocks
    resp.resident.discard(block)
    resp.fill_latency = (40, 40)
    await bench.start()
    older_slot = slot_in(bench, block, 0)
    younger_slot = slot_in(bench, block, 1)
    bench.arm(older_slot, gen=1, owner=0, deadline=100)
    bench.arm(younger_slot, gen=1, owner=0, deadline=100)
    older = bench.send(Command(OPC_RESTART, slot=older_slot, gen=1, owner=0, deadline=300))
    await wait_for(bench, lambda: any(r == RES_PARKED for _, _, r in resp.result_log))
    younger = bench.send(Command(OPC_STOP, slot=younger_slot, gen=1, owner=0, port=1))
    await bench.drain()
    bench.check()
    first = issued_entry(bench, OP_RESTART, block)
    replay = [op for op in bench.issue_log if op["win"] == first["win"] and op["replay"]]
    stop = issued_entry(bench, OP_STOP, block)
    assert replay, "the parked RESTART never replayed"
    assert stop["cycle"] > replay[0]["cycle"], \
        f"STOP issued at {stop['cycle']}, RESTART replayed at {replay[0]['cycle']}"
    assert older.completion[0] == ST_OK and younger.completion[0] == ST_OK


@watchdog.test(WATCHDOG_CYCLES)
async def test_follow_miss_after_issue(dut):
    """A younger operation issued behind an older one that then misses parks
    behind it, and both replay in window order."""
    bench = OrderBench(dut, seed=43)
    resp = bench.responder
    resp.latency = (4, 4)
    resp.fill_latency = (30, 30)
    block = 2 % bench.geometry.blocks
    resp.resident.discard(block)
    await bench.start()
    slots = [slot_in(bench, block, k) for k in range(2)]
    for slot in slots:
        bench.arm(slot, gen=2, owner=1, deadline=500)
    bench.ops_held = True
    first = bench.send(Command(OPC_RESTART, slot=slots[0], gen=2, owner=1, deadline=900))
    second = bench.send(Command(OPC_STOP, slot=slots[1], gen=2, owner=1, port=1))
    await wait_for(bench, lambda: second.accept_cycle is not None)
    await cycles(bench, 2)
    bench.ops_held = False
    await bench.drain()
    bench.check()
    restart = issued_entry(bench, OP_RESTART, block)
    stop = issued_entry(bench, OP_STOP, block)
    parked_at = [c for c, r in results_of(bench, restart["win"]) if r == RES_PARKED]
    assert parked_at and stop["cycle"] < parked_at[0], \
        f"STOP issued at {stop['cycle']}, RESTART parked at {parked_at}"
    assert [r for _, r in results_of(bench, stop["win"])][0] == RES_PARKED
    replays = [op for op in bench.issue_log if op["replay"]]
    assert [op["kind"] for op in replays] == [OP_RESTART, OP_STOP], replays
    assert first.completion[0] == ST_OK and second.completion[0] == ST_OK


@watchdog.test(WATCHDOG_CYCLES)
async def test_follow_retried(dut):
    """A younger operation issued behind an older one that is then retried is
    retried too, and the older one goes again only after the younger one's
    result, ahead of it."""
    bench = OrderBench(dut, seed=47)
    resp = bench.responder
    resp.latency = (4, 4)
    resp.mshrs = 0
    block = 1 % bench.geometry.blocks
    resp.resident.discard(block)
    await bench.start()
    slot = slot_in(bench, block, 0)
    bench.arm(slot, gen=5, owner=2, deadline=400)
    bench.ops_held = True
    restart = bench.send(Command(OPC_RESTART, slot=slot, gen=5, owner=2, deadline=800))
    stop = bench.send(Command(OPC_STOP, slot=slot, gen=5, owner=2, port=1))
    await wait_for(bench, lambda: stop.accept_cycle is not None)
    await cycles(bench, 2)
    bench.ops_held = False
    await cycles(bench, 60)
    resp.mshrs = 2
    await bench.drain()
    bench.check()
    first = issued_entry(bench, OP_RESTART, block)
    second = issued_entry(bench, OP_STOP, block)
    first_results = results_of(bench, first["win"])
    assert second["cycle"] < first_results[0][0], "the STOP did not follow the RESTART"
    assert first_results[0][1] == RES_RETRY
    second_done = results_of(bench, second["win"])[0][0]
    reissues = issues_of(bench, first["win"])[1:]
    assert reissues and reissues[0] > second_done, \
        f"RESTART reissued at {reissues[:1]} before the STOP's result at {second_done}"
    assert restart.completion[0] == ST_OK and stop.completion[0] == ST_OK


@watchdog.test(WATCHDOG_CYCLES)
async def test_follow_expire(dut):
    """A STOP may follow an EXPIRE of its block in flight, while an EXPIRE
    never follows an operation in flight."""
    bench = OrderBench(dut, seed=53)
    resp = bench.responder
    resp.latency = (5, 5)
    await bench.start()
    block = 2 % bench.geometry.blocks
    slots = [slot_in(bench, block, k) for k in range(2)]
    bench.arm(slots[0], gen=1, owner=0, deadline=200)
    bench.arm(slots[1], gen=1, owner=0, deadline=300)
    bench.ops_held = True
    bench.expires.append((block, 200))
    await wait_for(bench, lambda: not bench.expires)
    stop = bench.send(Command(OPC_STOP, slot=slots[1], gen=1, owner=0))
    await wait_for(bench, lambda: stop.accept_cycle is not None)
    bench.expires.append((block, 300))
    await wait_for(bench, lambda: not bench.expires)
    await cycles(bench, 2)
    bench.ops_held = False
    await bench.drain()
    bench.check()
    kinds = [op["kind"] for op in bench.issue_log if op["block"] == block]
    assert kinds == [OP_EXPIRE, OP_STOP, OP_EXPIRE], kinds
    expire, follower, last = [op for op in bench.issue_log if op["block"] == block]
    assert follower["cycle"] < results_of(bench, expire["win"])[0][0], \
        "the STOP waited for the EXPIRE's result"
    assert last["cycle"] > results_of(bench, follower["win"])[0][0], \
        "the second EXPIRE followed the STOP in flight"
    assert stop.completion[0] == ST_OK
    assert len(resp.leaf.events) == 1


@watchdog.test(WATCHDOG_CYCLES)
async def test_restart_behind_issued_restart(dut):
    """A RESTART never merges into an older one of its handle that is already
    issued. It follows it in flight, and each keeps its own outcome."""
    bench = OrderBench(dut, seed=59)
    resp = bench.responder
    resp.latency = (6, 6)
    await bench.start()
    block = 1
    slot = slot_in(bench, block, 3 % bench.geometry.d)
    bench.arm(slot, gen=4, owner=3, deadline=100)
    first = bench.send(Command(OPC_RESTART, slot=slot, gen=4, owner=3, deadline=500))
    await wait_for(bench, lambda: any(op["kind"] == OP_RESTART for op in bench.issue_log))
    second = bench.send(Command(OPC_RESTART, slot=slot, gen=4, owner=3, deadline=600, port=1))
    await bench.drain()
    bench.check()
    assert not bench.retired, f"merge retired gate entries {bench.retired}"
    restarts = [op for op in bench.issue_log if op["kind"] == OP_RESTART]
    assert [op["deadline"] for op in restarts] == [500, 600], restarts
    assert restarts[1]["cycle"] < results_of(bench, restarts[0]["win"])[0][0], \
        "the second RESTART waited for the first one's result"
    assert first.completion[0] == ST_OK and second.completion[0] == ST_OK
    assert resp.leaf.entry(slot).deadline == 600


@watchdog.test(WATCHDOG_CYCLES)
async def test_expires_with_full_window(dut):
    """With every command entry taken and the leaf cache taking nothing, the
    window still admits WIN_EXPIRE EXPIREs, and the next one waits."""
    bench = OrderBench(dut, seed=61)
    await bench.start()
    bench.ops_held = True
    bench.plug()
    ports = bench.geometry.ports
    blocks = bench.geometry.blocks
    for k in range(WIN_COMMAND + 6):
        slot = slot_in(bench, (k + 3) % blocks, k % bench.geometry.d)
        bench.send(Command(OPC_STOP, slot=slot, gen=1, owner=0, port=k % ports))
    await wait_for(bench, lambda: len(bench.accepted) == WIN_COMMAND)
    await cycles(bench, 4)
    assert int(dut.order_ingress_cmd_ready.value) == 0
    for k in range(WIN_EXPIRE + 1):
        bench.expires.append(((k * 5 + 1) % blocks, 1000 + k))
    await wait_for(bench, lambda: len(bench.expires) == 1, limit=40)
    await cycles(bench, 20)
    assert len(bench.expires) == 1, f"{len(bench.expires)} EXPIREs still offered"
    assert int(dut.order_root_expire_ready.value) == 0
    assert len(bench.accepted) == WIN_COMMAND
    bench.ops_held = False
    await bench.drain()
    bench.check()
    assert not bench.expires


# ----------------------------------------------------------------------------
# EXPIRE priority at issue
# ----------------------------------------------------------------------------

# An EXPIRE whose block has nothing older waiting is picked ahead of every
# other ready entry. It then takes at most one cycle to enter the issue
# buffer and one to reach the leaf cache, plus the operation ahead of it.
EXPIRE_ISSUE_CYCLES = 4


def retry_forever(bench, blocks, first_port=0):
    """Send one STOP on each block, which the leaf cache misses and, with no
    free MSHR, answers RES_RETRY on every issue."""
    resp = bench.responder
    resp.mshrs = 0
    commands = []
    for index, block in enumerate(blocks):
        resp.resident.discard(block)
        slot = slot_in(bench, block, 0)
        bench.arm(slot, gen=1, owner=0, deadline=900 + block)
        commands.append(bench.send(Command(OPC_STOP, slot=slot, gen=1, owner=0,
                                           port=(first_port + index) % bench.geometry.ports)))
    return commands


async def expire_issue_cycle(bench, block, limit):
    """Wait for the EXPIRE to enter the window and return the cycles from its
    entry to its first issue, or None when it is not issued within limit."""
    await wait_for(bench, lambda: not bench.expires)
    entered = [cycle for cycle, entry_block in bench.expire_entered if entry_block == block][-1]
    for _ in range(limit):
        ops = [op for op in bench.issue_log if op["kind"] == OP_EXPIRE and op["block"] == block]
        if ops:
            return ops[0]["cycle"] - entered
        await RisingEdge(bench.dut.clk)
    return None


@watchdog.test(WATCHDOG_CYCLES)
async def test_expire_ahead_of_retried_commands(dut):
    """Older commands that the leaf cache answers RES_RETRY on every issue do
    not hold back a younger EXPIRE of another block."""
    bench = OrderBench(dut, seed=67)
    resp = bench.responder
    resp.latency = (1, 1)
    await bench.start()
    target = bench.geometry.blocks - 1
    retry_forever(bench, list(range(min(target, 10))))
    bench.arm(slot_in(bench, target, 1), gen=1, owner=0, deadline=400)
    await cycles(bench, 40)
    assert resp.retries >= 20, f"only {resp.retries} retries"

    bench.expires.append((target, 400))
    delay = await expire_issue_cycle(bench, target, 60)
    assert delay is not None and delay <= EXPIRE_ISSUE_CYCLES, \
        f"EXPIRE issued {delay} cycles after entry behind retried commands"
    resp.mshrs = 16
    await bench.drain()
    bench.check()
    assert len(resp.leaf.events) == 1


@watchdog.test(WATCHDOG_CYCLES)
async def test_expire_behind_own_block(dut):
    """With older commands retried on every issue, an EXPIRE whose block holds
    an older retried STOP waits for that STOP, while an EXPIRE of another block
    issues at once."""
    bench = OrderBench(dut, seed=71)
    resp = bench.responder
    resp.latency = (1, 1)
    await bench.start()
    target = bench.geometry.blocks - 1
    free = bench.geometry.blocks - 2
    commands = retry_forever(bench, list(range(min(free, 8))) + [target])
    stop = commands[-1]
    bench.arm(slot_in(bench, free, 0), gen=1, owner=0, deadline=900 + target)
    await cycles(bench, 40)

    bench.expires.append((target, 900 + target))
    bench.expires.append((free, 900 + target))
    delay = await expire_issue_cycle(bench, free, 60)
    assert delay is not None and delay <= EXPIRE_ISSUE_CYCLES, \
        f"EXPIRE of a free block issued {delay} cycles after entry"
    await cycles(bench, 40)
    assert not any(op["kind"] == OP_EXPIRE and op["block"] == target
                   for op in bench.issue_log), "EXPIRE issued ahead of an older STOP of its block"

    resp.mshrs = 16
    await bench.drain()
    bench.check()
    ops = [op for op in bench.issue_log if op["block"] == target]
    expire = [op for op in ops if op["kind"] == OP_EXPIRE]
    last_stop = [op for op in ops if op["kind"] == OP_STOP][-1]
    assert len(expire) == 1 and expire[0]["cycle"] > last_stop["cycle"], ops
    assert stop.completion[0] == ST_OK, stop.completion
    assert len(resp.leaf.events) == 1


# ----------------------------------------------------------------------------
# Protocol model cases
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_retry_reissued_first(dut):
    """After the window sees RES_RETRY for an operation, it issues no younger
    operation of that block before it has issued the retried one again
    (PM-3). Three commands of one block are retried for want of an MSHR,
    the younger ones by the retry shadow, for 60 cycles before MSHRs free."""
    bench = OrderBench(dut, seed=73)
    resp = bench.responder
    resp.latency = (4, 4)
    resp.mshrs = 0
    block = 2 % bench.geometry.blocks
    resp.resident.discard(block)
    await bench.start()
    d = bench.geometry.d
    offsets = [0, 1 % d, 2 % d]
    for offset in offsets:
        bench.arm(slot_in(bench, block, offset), gen=3, owner=1, deadline=600 + offset)
    bench.ops_held = True
    plan = [bench.send(Command(OPC_RESTART, slot=slot_in(bench, block, offsets[0]), gen=3,
                               owner=1, deadline=900)),
            bench.send(Command(OPC_STOP, slot=slot_in(bench, block, offsets[1]), gen=3, owner=1,
                               port=1 % bench.geometry.ports)),
            bench.send(Command(OPC_RESTART, slot=slot_in(bench, block, offsets[2]), gen=3,
                               owner=1, deadline=950, port=2 % bench.geometry.ports))]
    await wait_for(bench, lambda: plan[-1].accept_cycle is not None)
    await cycles(bench, 2)
    bench.ops_held = False
    await cycles(bench, 60)
    resp.mshrs = 2
    await bench.drain()
    bench.check()

    # window order of the three entries, known from their offsets
    ops = [op for op in bench.issue_log if op["block"] == block]
    age = {}
    for op in ops:
        age.setdefault(op["win"], offsets.index(op["offset"]))
    retries = [(cycle, win) for cycle, win, result in resp.result_log
               if result == RES_RETRY and win in age]
    assert len(retries) >= 4, f"only {len(retries)} retries of block {block}"
    for seen, win in retries:
        later = [op for op in ops if op["picked"] >= seen]
        reissue = next((n for n, op in enumerate(later) if op["win"] == win), None)
        assert reissue is not None, f"entry {win} retried at {seen} and never issued again"
        ahead = [(op["picked"], op["win"]) for op in later[:reissue] if age[op["win"]] > age[win]]
        assert not ahead, \
            f"entry {win} retried at cycle {seen}; younger entries issued first at {ahead}"
    assert all(command.completion[0] == ST_OK for command in plan), \
        [command.completion for command in plan]


@watchdog.test(WATCHDOG_CYCLES)
async def test_clear_behind_parked_expire(dut):
    """An EXPIRE misses and parks, its fill fails and fences the block, and a
    fence clear of the block enters before the window has seen the
    EXPIRE's RES_PARKED (PM-16, case 6.6 of the protocol models). The clear
    must be issued only after the EXPIRE's replay, and complete after it.
    The block's timer is not due, so the EXPIRE frees nothing and the clear
    delivers it as a LOST event."""
    bench = OrderBench(dut, seed=79)
    resp = bench.responder
    resp.latency = (10, 10)
    resp.fill_latency = (2, 2)
    block = 3 % bench.geometry.blocks
    resp.resident.discard(block)

    # the fill of the block fails: both leaf copies fence it as it returns
    fill_due = resp.fill_due

    def failing_fill(cycle):
        if resp.mshr.get(block, cycle + 1) <= cycle:
            bench.fence(block)
        return fill_due(cycle)

    resp.fill_due = failing_fill
    await bench.start()
    slot = slot_in(bench, block, 1)
    bench.arm(slot, gen=6, owner=3, deadline=900)

    bench.expires.append((block, 500))
    await wait_for(bench, lambda: block in bench.reference.fenced, limit=200)
    bench.fence_clears.append(block)
    await wait_for(bench, lambda: not bench.fence_clears, limit=50)
    entered = bench.cycle
    await bench.drain()
    bench.check()

    ops = [op for op in bench.issue_log if op["block"] == block]
    expire = [op for op in ops if op["kind"] == OP_EXPIRE]
    clear = [op for op in ops if op["kind"] == OP_FENCE_CLEAR]
    assert len(expire) == 2 and expire[1]["replay"] and len(clear) == 1, \
        [(op["cycle"], op["kind"], op["replay"]) for op in ops]
    parked = [cycle for cycle, result in results_of(bench, expire[0]["win"])
              if result == RES_PARKED]
    assert parked and entered < parked[0], \
        f"clear entered at {entered}, after the EXPIRE's RES_PARKED at {parked}; test is void"
    assert clear[0]["picked"] > expire[1]["picked"], \
        f"clear issued at {clear[0]['picked']}, EXPIRE replayed at {expire[1]['picked']}"
    replay_done = [cycle for cycle, _ in results_of(bench, expire[0]["win"])][-1]
    clear_done = [cycle for cycle, _ in results_of(bench, clear[0]["win"])][-1]
    assert clear_done > replay_done, \
        f"clear completed at {clear_done}, EXPIRE replay at {replay_done}"
    assert not resp.leaf.events, f"EXPIRE of a fenced block fired {resp.leaf.events}"
    assert resp.leaf.lost == [(slot, 6, 900)], resp.leaf.lost
    assert block not in resp.leaf.fenced
