# ============================================================================
# test_lcache.py
# Leaf cache directed tests
# ============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from lcache_env import CheckError, Env, WB_ENTRIES
from lcache_model import (ENT_ARMED, ENT_FREE, ENT_RESERVED, ENT_UNWRITTEN, ERR_FILL, ERR_WRITEBACK,
                          EV_LOST, Entry, MshrPool, ReadOrder, OP_EXPIRE, OP_FENCE_CLEAR, OP_HARVEST, OP_REBUILD,
                          OP_RESTART, OP_START, OP_STOP, OP_SWEEP, RES_DONE, RES_PARKED,
                          RES_RETRY, ST_FENCED, ST_OK, ST_STALE)
import watchdog

WATCHDOG_CYCLES = 200_000

OWNER = 3
GEN = 5


def armed(deadline, gen=GEN, owner=OWNER, tag=0x5A):
    return Entry(deadline & 0xFFFFFFFF, gen, owner, ENT_ARMED, tag)


def mixed_block(env, base):
    """Armed entries in even slots, free and never-written ones in odd slots."""
    entries = []
    for offset in range(env.geo.d):
        if offset % 2 == 0:
            entries.append(armed(env.now + base + offset, tag=offset))
        else:
            entries.append(Entry(state=ENT_FREE if offset % 4 == 1 else ENT_UNWRITTEN, gen=offset))
    return entries


def same_set(env, index, count):
    sets = env.geo.cache_blocks // 4
    return [index + k * sets for k in range(1, count + 1)]


def stale_stop(env, block, offset=0):
    return env.issue(OP_STOP, block, offset=offset, gen=GEN + 1, owner=OWNER)


def is_resident(env, block):
    return block in env.resident.values()


def install_cycles(env, block):
    return [cycle for kind, cycle, item in env.log if kind == "install" and item == block]


def results_of(env, op):
    return [code for item, code, _, _ in env.results if item is op]


def result_cycles(env, op):
    return [cycle for item, _, _, cycle in env.results if item is op]


def statuses_of(env, op):
    return [status for item, _, status, _ in env.results if item is op]


def reads_of(env, block):
    return [item[1] for item in env.events("ar") if item[2] == block]


async def started(dut, **options):
    env = Env(dut, **options)
    await env.start()
    return env


# ----------------------------------------------------------------------------
# Hits, statuses and throughput
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_hits(dut):
    env = await started(dut)
    block = 1
    env.load_block(block, mixed_block(env, 100))

    first = env.issue(OP_HARVEST, block)
    await env.drain()
    assert results_of(env, first) == [RES_PARKED, RES_DONE]
    reserved = [offset for blk, offset, _ in env.harvested if blk == block]
    assert len(reserved) == min(4, env.geo.d // 2)

    # starts with gate markers, then every leaf status
    for number, offset in enumerate(reserved):
        env.issue(OP_START, block, offset=offset, gen=9, owner=OWNER, deadline=env.now + 50 + number,
                  tag=0x100 + number, gate=1, gate_id=number)
    env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER)
    env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER)
    env.issue(OP_STOP, block, offset=2, gen=GEN, owner=OWNER + 1)
    env.issue(OP_RESTART, block, offset=2, gen=GEN, owner=OWNER, deadline=env.now + 10, gate=1,
              gate_id=40)
    env.issue(OP_RESTART, block, offset=2, gen=GEN + 3, owner=OWNER, deadline=env.now + 5, gate=1,
              gate_id=41)
    env.issue(OP_RESTART, block, offset=reserved[0], gen=9, owner=OWNER, deadline=env.now + 10)
    env.issue(OP_EXPIRE, block, deadline=env.now + 10)
    env.issue(OP_EXPIRE, block, deadline=env.now + 7777)
    env.issue(OP_SWEEP, block)
    await env.drain()
    assert env.events_seen == 2
    assert all(code == RES_DONE for _, code, _, _ in env.results[2:])

    # back-to-back hits on one block keep one operation every two cycles
    ops = [stale_stop(env, block, offset % env.geo.d) for offset in range(40)]
    await env.wait_until(lambda: all(results_of(env, op) for op in ops), 400)
    done = [index for index, (op, _, _, _) in enumerate(env.results) if op in ops]
    assert len(done) == 40
    await env.drain()
    starts = [item[1] for item in env.log if item[0] == "ar"]
    assert len(starts) == 1, "hits caused reads"


@watchdog.test(WATCHDOG_CYCLES)
async def test_handover(dut):
    """A STOP with handover reserves its own slot or a FREE one of its block and
    sends no count change. A miss, a stale handle or a retry returns the credit
    with no slot, and START and STOP churn on one block spreads over its slots."""
    env = await started(dut)
    block = 2
    env.load_block(block, mixed_block(env, 300))
    stale = stale_stop(env, block)
    stale["handover"] = 1
    offset = 0
    gen = GEN
    env.issue(OP_STOP, block, offset=offset, gen=gen, owner=OWNER, handover=1)
    await env.drain()
    assert results_of(env, stale) == [RES_PARKED, RES_DONE]
    assert len(env.handed) == 1

    chosen_slots = []
    for number in range(24):
        _, offset, _ = env.handed[-1]
        chosen_slots.append(offset)
        gen = (env.model.entries(block)[offset].gen + 1) & 0xFFF
        env.issue(OP_START, block, offset=offset, gen=gen, owner=OWNER,
                  deadline=env.now + 500 + number, tag=number)
        env.issue(OP_STOP, block, offset=offset, gen=gen, owner=OWNER, handover=1)
        await env.drain()
        assert len(env.handed) == number + 2
    assert len(set(chosen_slots)) > 1, f"handover kept to slot {chosen_slots[0]}"
    assert any(chosen != own for _, chosen, own in env.handed), "never handed a FREE slot"


@watchdog.test(WATCHDOG_CYCLES)
async def test_back_to_back_handover(dut):
    """STOPs with handover, RESTARTs and a HARVEST of one resident block, each
    issued in the slot after the one before. Every operation must see the
    RESERVED entries and the minimum written just ahead of it, so no slot is
    reserved twice and every update matches the model."""
    env = await started(dut)
    block = 4
    entries = [armed(env.now + 50 + n) for n in range(env.geo.d)]
    entries[-1] = Entry(state=ENT_FREE, gen=9)
    env.load_block(block, entries)
    stale_stop(env, block, 1)
    await env.drain()

    begin_handed = len(env.handed)
    begin_harvested = len(env.harvested)
    ops = []
    for offset in range(0, env.geo.d - 1, 2):
        ops.append(env.issue(OP_STOP, block, offset=offset, gen=GEN, owner=OWNER, handover=1))
        ops.append(env.issue(OP_RESTART, block, offset=offset + 1, gen=GEN, owner=OWNER,
                             deadline=env.now + 7 + offset))
    ops.append(env.issue(OP_HARVEST, block))
    await env.drain()

    issued = [op["issued"][0] for op in ops]
    assert min(b - a for a, b in zip(issued, issued[1:])) == 2, f"issue cycles {issued}"
    slots = [(b, chosen) for b, chosen, _ in list(env.handed)[begin_handed:]]
    slots += [(b, offset) for b, offset, _ in list(env.harvested)[begin_harvested:]]
    assert slots and len(slots) == len(set(slots)), f"a slot was reserved twice: {slots}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_hit_rate(dut):
    env = await started(dut)
    block = 2
    env.load_block(block, mixed_block(env, 10))
    stale_stop(env, block)
    await env.drain()

    count = 64
    ops = [env.issue(OP_RESTART, block, offset=2 * (n % (env.geo.d // 2)), gen=GEN, owner=OWNER,
                     deadline=env.now + 1000 + n) for n in range(count)]
    begin = env.cycle
    await env.wait_until(lambda: results_of(env, ops[-1]), 1000)
    cycles = env.cycle - begin
    await env.drain()
    assert cycles <= 2 * count + 10, f"{count} hits took {cycles} cycles"


# ----------------------------------------------------------------------------
# Misses, merges and replays
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_miss_merge_replay(dut):
    env = await started(dut, read_latency=80)
    block = 3
    env.load_block(block, mixed_block(env, 30))
    ops = [env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER),
           env.issue(OP_RESTART, block, offset=2, gen=GEN, owner=OWNER, deadline=env.now + 3),
           stale_stop(env, block, 4 % env.geo.d)]
    await env.drain()
    for op in ops:
        assert results_of(env, op) == [RES_PARKED, RES_DONE], results_of(env, op)
    assert len(env.events("ar")) == 1, "merged misses read the block again"
    assert len(env.events("fill")) == 1

    # an operation that reaches a pinned line ahead of the replays is retried
    other = 3 + env.geo.cache_blocks // 4
    env.load_block(other, mixed_block(env, 40))
    parked = [stale_stop(env, other, 0), stale_stop(env, other, 2)]
    await env.wait_until(lambda: int(dut.u_lcache.s0_is_install.value) == 1, 400)
    rogue = stale_stop(env, other, 6 % env.geo.d)
    rogue["seq"] = -1
    rogue["free_order"] = True
    await env.drain()
    assert results_of(env, rogue)[0] == RES_RETRY, results_of(env, rogue)
    assert results_of(env, rogue)[-1] == RES_DONE
    for op in parked:
        assert results_of(env, op) == [RES_PARKED, RES_DONE]


@watchdog.test(WATCHDOG_CYCLES)
async def test_mshr_limits(dut):
    env = await started(dut, read_latency=30)
    blocks = [10 + n for n in range(18)]
    for block in blocks:
        env.load_block(block, mixed_block(env, 60))
    env.hold_reads = True
    commands = [stale_stop(env, block) for block in blocks[:15]]
    await env.wait_until(lambda: len(env.results) >= 15, 400)
    for op in commands[:14]:
        assert results_of(env, op)[0] == RES_PARKED
    assert results_of(env, commands[14])[0] == RES_RETRY, "a 15th command took a held register"

    # the held registers still take an EXPIRE and a prefetch
    expire = env.issue(OP_EXPIRE, blocks[15], deadline=env.now + 60)
    await env.wait_until(lambda: results_of(env, expire), 400)
    assert results_of(env, expire)[0] == RES_PARKED
    env.prefetches.append(blocks[16])
    await env.wait_until(lambda: env.events("prefetch"), 200)
    assert results_of(env, commands[14])[-1] == RES_RETRY

    # every register is open now, so a second EXPIRE waits for one
    late = env.issue(OP_EXPIRE, blocks[17], deadline=env.now + 7)
    await env.wait_until(lambda: results_of(env, late), 400)
    assert results_of(env, late)[0] == RES_PARKED, "a waiting EXPIRE was not parked"
    assert not reads_of(env, blocks[17]), "an EXPIRE read its block with every register open"

    env.hold_reads = False
    await env.drain()
    assert results_of(env, late) == [RES_PARKED, RES_DONE], results_of(env, late)
    assert results_of(env, commands[14])[-1] == RES_DONE
    assert env.events_seen == 1
    assert blocks[16] in [item[2] for item in env.events("ar")], "prefetch not read"


def pool_of(dut):
    pool = MshrPool()
    pool.expire_waits = len(dut.u_lcache.u_mshr.wait_valid_q)
    return pool


def installs(env):
    return [item[2] for item in env.events("install")]


def block_reads(env):
    return [item[2] for item in env.events("ar")]


@watchdog.test(WATCHDOG_CYCLES)
async def test_expire_register_priority(dut):
    env = await started(dut, read_latency=30)
    pool = pool_of(dut)
    commands = [10 + n for n in range(14)]
    expires = [30, 31, 32]
    late_block = 40
    for block in commands + expires + [late_block]:
        env.load_block(block, mixed_block(env, 300))
    env.hold_reads = True

    # commands take the 14 shared registers, two EXPIREs the held ones
    ops = [stale_stop(env, block) for block in commands]
    await env.wait_until(lambda: len(env.results) >= len(ops), 400)
    ops += [env.issue(OP_EXPIRE, block, deadline=env.now + 300) for block in expires[:2]]
    await env.wait_until(lambda: len(env.results) >= len(ops), 400)
    for op in ops:
        kind = OP_EXPIRE if op["block"] in expires else OP_STOP
        assert results_of(env, op) == [pool.miss(kind, op["block"])], (op["block"], results_of(env, op))

    # the third EXPIRE finds none free and waits, and a command miss is retried
    waiting = env.issue(OP_EXPIRE, expires[2], deadline=env.now + 300)
    await env.wait_until(lambda: results_of(env, waiting), 400)
    assert results_of(env, waiting) == [pool.miss(OP_EXPIRE, expires[2])]
    late = stale_stop(env, late_block)
    await env.wait_until(lambda: results_of(env, late), 400)
    assert results_of(env, late)[0] == pool.miss(OP_STOP, late_block)
    assert block_reads(env) == pool.reads, (block_reads(env), pool.reads)

    # The first command fill frees a shared register while the late command
    # keeps being retried. The register goes to the waiting EXPIRE.
    env.read_credit = 1
    await env.wait_until(lambda: installs(env), 400)
    pool.close(installs(env)[0])
    await env.wait_until(lambda: len(block_reads(env)) >= len(pool.reads), 400)
    for _ in range(40):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert block_reads(env) == pool.reads, (block_reads(env), pool.reads)
    assert set(results_of(env, late)) == {pool.miss(OP_STOP, late_block)}, results_of(env, late)

    env.hold_reads = False
    await env.drain()
    assert results_of(env, waiting) == [RES_PARKED, RES_DONE]
    assert results_of(env, late)[-1] == RES_DONE
    assert block_reads(env).index(expires[2]) < block_reads(env).index(late_block)


@watchdog.test(WATCHDOG_CYCLES)
async def test_held_fill_gives_up(dut):
    env = await started(dut, read_latency=30)
    pool = pool_of(dut)
    held = [50, 51]
    commands = [10 + n for n in range(14)]
    expire_block = 60
    for block in held + commands + [expire_block]:
        env.load_block(block, mixed_block(env, 300))
    env.hold_reads = True

    # two prefetches for different deadlines, and their fills arrive first
    for number, block in enumerate(held):
        deadline = env.now + 400 + 100 * number
        env.prefetches.append((block, deadline))
        assert pool.prefetch(block, deadline)
    await env.wait_until(lambda: len(env.events("prefetch")) == len(held), 200)
    ops = [stale_stop(env, block) for block in commands]
    await env.wait_until(lambda: len(env.results) >= len(ops), 400)
    for op in ops:
        assert results_of(env, op) == [pool.miss(OP_STOP, op["block"], env.now)]
    env.read_credit = len(held)
    for _ in range(env.read_latency + 80):
        await RisingEdge(dut.clk)
    await ReadOnly()
    expect_held = [block for block in held if pool.filled(block) == "held"]
    assert expect_held == held
    assert not installs(env), f"a prefetched fill was installed while it could be held: {installs(env)}"

    # an EXPIRE with no register free makes one held fill give its register up
    expire = env.issue(OP_EXPIRE, expire_block, deadline=env.now + 300)
    await env.wait_until(lambda: results_of(env, expire), 400)
    assert results_of(env, expire) == [pool.miss(OP_EXPIRE, expire_block, env.now)]
    await env.wait_until(lambda: expire_block in block_reads(env), 400)
    for _ in range(20):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert installs(env) == pool.released, (installs(env), pool.released)
    for block in installs(env):
        pool.close(block)
    assert block_reads(env) == pool.reads, (block_reads(env), pool.reads)
    protect = int(dut.u_lcache.u_tags.line_protect_q.value)
    for line, block in env.resident.items():
        if block in held:
            assert not protect >> line & 1, f"block {block} was installed protected"

    env.hold_reads = False
    await env.drain()
    assert results_of(env, expire) == [RES_PARKED, RES_DONE]
    assert env.events_seen == 1


def spare_blocks(env, count, used):
    blocks = [block for block in range(8, env.geo.blocks) if block not in used]
    assert len(blocks) >= count, "too few blocks at this geometry"
    return blocks[:count]


async def fill_registers(env, pool, blocks):
    """Commands take the 14 shared registers and two EXPIREs the held ones,
    and no read is answered."""
    env.hold_reads = True
    ops = [stale_stop(env, block) for block in blocks[:14]]
    await env.wait_until(lambda: len(results_of(env, ops[-1])) > 0, 400)
    ops += [env.issue(OP_EXPIRE, block, deadline=env.now + 300) for block in blocks[14:16]]
    await env.wait_until(lambda: len(results_of(env, ops[-1])) > 0, 400)
    for op in ops:
        assert results_of(env, op) == [pool.miss(op["kind"], op["block"])], \
            (op["block"], results_of(env, op))


def expire_waiting(dut):
    return int(dut.u_lcache.u_mshr.wait_valid_q.value) != 0


@watchdog.test(WATCHDOG_CYCLES)
async def test_expire_wait_merge(dut):
    """Operations that reach a block whose EXPIRE waits for a register park
    on the waiting entry and replay behind the EXPIRE on its one read."""
    env = await started(dut, read_latency=30)
    pool = pool_of(dut)
    block = 5
    fillers = spare_blocks(env, 16, {block})
    for item in fillers + [block]:
        env.load_block(item, mixed_block(env, 300))
    await fill_registers(env, pool, fillers)

    # the STOPs follow the EXPIRE before its result, as the window issues them
    ops = [env.issue(OP_EXPIRE, block, deadline=env.now + 300),
           env.issue(OP_STOP, block, offset=2 % env.geo.d, gen=GEN, owner=OWNER),
           stale_stop(env, block, 4 % env.geo.d)]
    await env.wait_until(lambda: len(results_of(env, ops[-1])) > 0, 400)
    for op in ops:
        assert results_of(env, op) == [pool.miss(op["kind"], block)], results_of(env, op)
    assert expire_waiting(dut), "the EXPIRE took a register with none free"
    assert not reads_of(env, block), "a waiting EXPIRE read its block"

    env.hold_reads = False
    await env.drain()
    for op in ops:
        assert results_of(env, op) == [RES_PARKED, RES_DONE], results_of(env, op)
    done = [result_cycles(env, op)[-1] for op in ops]
    assert done == sorted(done), f"replays out of order: {done}"
    assert len(reads_of(env, block)) == 1, "merged operations read the block again"


@watchdog.test(WATCHDOG_CYCLES)
async def test_expire_wait_writeback_error(dut):
    """An EXPIRE that waits for a register behind the writeback of its own
    block, whose write then fails, is dropped without a read when it takes a
    register, and replays on the fenced block."""
    env = await started(dut, read_latency=20, write_latency=3000)
    pool = pool_of(dut)
    victim = same_set(env, 1, 1)[0]
    others = same_set(env, 1, 6)[1:]
    fillers = spare_blocks(env, 16, set([victim] + others))
    for block in [victim] + others + fillers:
        env.load_block(block, mixed_block(env, 500))
    env.wb_errors.add(victim)

    env.issue(OP_STOP, victim, offset=0, gen=GEN, owner=OWNER)
    await env.wait_until(lambda: is_resident(env, victim) and not env.inflight, 2000)

    def responded():
        return victim in [item[2] for item in env.events("b")]

    assert await evict_by_set(env, victim, others), "victim never written back"
    await env.wait_until(lambda: not env.inflight and not env.pending, 2000)
    assert not responded(), "the write response came before the registers were taken"

    await fill_registers(env, pool, fillers)
    waiting = env.issue(OP_EXPIRE, victim, deadline=env.now + 500)
    await env.wait_until(lambda: results_of(env, waiting), 400)
    assert results_of(env, waiting) == [pool.miss(OP_EXPIRE, victim)]
    assert expire_waiting(dut), "the EXPIRE took a register with none free"

    # the failed write response arrives while the EXPIRE still waits
    await env.wait_until(responded, 4000)
    for _ in range(10):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert expire_waiting(dut), "the EXPIRE stopped waiting with every register open"
    assert results_of(env, waiting) == [RES_PARKED], "the EXPIRE replayed before a register freed"

    env.hold_reads = False
    await env.drain(8000)
    assert results_of(env, waiting) == [RES_PARKED, RES_DONE], results_of(env, waiting)
    assert statuses_of(env, waiting)[-1] == ST_FENCED
    assert (ERR_WRITEBACK, victim) in env.errors_seen
    assert len(reads_of(env, victim)) == 1, "fenced block read again"
    lost = lost_in(env, victim)
    armed = sum(1 for entry in env.evicted_rows[victim] if entry.state == ENT_ARMED)
    assert len(lost) == armed and armed > 0, f"{len(lost)} LOST events, {armed} ARMED"


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_during_init(dut):
    """A prefetch offered from the first cycle after reset is taken only once
    the fence walk has ended, and reads nothing before."""
    env = await started(dut, read_latency=30)
    block = 5
    await env.reset()
    env.load_block(block, mixed_block(env, 300))
    env.prefetches.append(block)
    await ReadOnly()
    assert int(dut.init_done.value) == 0, "the fence walk ended in the reset cycle"
    while int(dut.init_done.value) == 0:
        assert int(dut.prefetch_ready.value) == 0, "a prefetch was taken during the fence walk"
        assert int(dut.ar_valid.value) == 0, "a read was issued during the fence walk"
        await RisingEdge(dut.clk)
        await ReadOnly()
    await env.wait_until(lambda: env.events("prefetch"), 100)
    await env.drain()
    assert reads_of(env, block), "the prefetch after the fence walk was not read"


@watchdog.test(WATCHDOG_CYCLES)
async def test_retry_shadow(dut):
    env = await started(dut, read_latency=30)
    fillers = [40 + n for n in range(14)]
    target = 60
    for block in fillers + [target]:
        env.load_block(block, mixed_block(env, 300))
    env.hold_reads = True
    for block in fillers:
        stale_stop(env, block)
    await env.wait_until(lambda: len(env.results) >= 14, 400)

    # The older RESTART finds no miss register and is retried. A prefetch then
    # opens one for its block before the younger STOP of the same timer
    # arrives, which must not park ahead of the RESTART.
    older = env.issue(OP_RESTART, target, offset=0, gen=GEN, owner=OWNER, deadline=env.now + 700)
    younger = env.issue(OP_STOP, target, offset=0, gen=GEN, owner=OWNER)
    await env.wait_until(lambda: older in env.inflight or results_of(env, older), 100)
    env.prefetches.append(target)
    await env.wait_until(lambda: results_of(env, younger), 100)
    accepted = [item[1] for item in env.events("prefetch")]
    assert accepted and results_of(env, older)[0] == RES_RETRY, "the case was not reached"
    assert older["issued"][0] < accepted[0] < younger["issued"][0], "the prefetch came elsewhere"
    assert results_of(env, younger)[0] == RES_RETRY, "the younger STOP was not retried"

    env.hold_reads = False
    await env.drain()
    finished = {id(op): (cycle, status) for op, code, status, cycle in env.results
                if code == RES_DONE}
    assert finished[id(older)][0] < finished[id(younger)][0], "the STOP overtook the RESTART"
    assert finished[id(older)][1] == ST_OK and finished[id(younger)][1] == ST_OK


@watchdog.test(WATCHDOG_CYCLES)
async def test_retry_shadow_pinned(dut):
    env = await started(dut, read_latency=30)
    block = 7
    env.load_block(block, mixed_block(env, 300))
    parked = stale_stop(env, block, 2)
    await env.wait_until(lambda: int(dut.u_lcache.s0_is_install.value) == 1, 400)

    # Two operations issued in a race with the fill notice: the older one
    # meets the pinned line and is retried, the replay then unpins the line,
    # and the younger one arrives before the window has seen the retry.
    for _ in range(3):
        await RisingEdge(dut.clk)
    await ReadOnly()
    older = env.issue(OP_RESTART, block, offset=0, gen=GEN, owner=OWNER, deadline=env.now + 700,
                      free_order=True)
    younger = env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER, free_order=True)
    await env.drain()
    assert results_of(env, older)[0] == RES_RETRY
    assert older["issued"][0] < parked["issued"][-1] < younger["issued"][0] < \
        result_cycles(env, older)[0], "the case was not reached"
    assert results_of(env, younger)[0] == RES_RETRY, "the younger STOP was not retried"
    finished = {id(op): (cycle, status) for op, code, status, cycle in env.results
                if code == RES_DONE}
    assert finished[id(older)][0] < finished[id(younger)][0], "the STOP overtook the RESTART"
    assert finished[id(older)][1] == ST_OK and finished[id(younger)][1] == ST_OK


# ----------------------------------------------------------------------------
# Prefetch protection
# ----------------------------------------------------------------------------


async def prefetch(env, block):
    """A prefetch whose fill is held until a stale STOP of the block joins
    it, which installs the line protected."""
    env.prefetches.append(block)
    await env.wait_until(lambda: block in held_now(env) or is_resident(env, block), 400)
    if not is_resident(env, block):
        stale_stop(env, block)
        await env.wait_until(lambda: is_resident(env, block), 400)


async def pin(env, blocks):
    """Lines whose replays the window holds back stay pinned."""
    env.hold_replays.update(blocks)
    for block in blocks:
        stale_stop(env, block)
        await env.wait_until(lambda: is_resident(env, block), 400)


@watchdog.test(WATCHDOG_CYCLES)
async def test_protect_limit(dut):
    env = await started(dut, read_latency=30)
    blocks = same_set(env, 2, 5)
    prefetched, pinned, late = blocks[:3], blocks[3], blocks[4]
    for block in blocks:
        env.load_block(block, mixed_block(env, 900))

    # three prefetched lines and a pinned one fill the set, and only two of
    # the prefetched lines may be protected
    for block in prefetched:
        await prefetch(env, block)
    await pin(env, [pinned])
    stale_stop(env, late)
    await env.wait_until(lambda: is_resident(env, late), 400)
    assert not is_resident(env, prefetched[2]), "the third prefetched line was not the victim"
    assert is_resident(env, prefetched[0]) and is_resident(env, prefetched[1])

    env.hold_replays.clear()
    await env.drain()


@watchdog.test(WATCHDOG_CYCLES)
async def test_protect_release(dut):
    env = await started(dut, read_latency=30)
    blocks = same_set(env, 3, 9)
    pinned, guarded, waiting = blocks[:3], blocks[3:6], blocks[6:]
    for block in blocks:
        env.load_block(block, mixed_block(env, 900))
    await pin(env, pinned)

    async def blocked(block, cycles):
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await ReadOnly()
        return not is_resident(env, block)

    # A RESTART that keeps the minimum leaves the protection, and one that
    # moves the minimum (entry 0) releases it
    await prefetch(env, guarded[0])
    stale_stop(env, waiting[0])
    assert await blocked(waiting[0], 150), "a miss evicted a protected line"
    env.issue(OP_RESTART, guarded[0], offset=2, gen=GEN, owner=OWNER, deadline=env.now + 5000)
    assert await blocked(waiting[0], 150), "a RESTART that kept the minimum released the line"
    moved = env.issue(OP_RESTART, guarded[0], offset=0, gen=GEN, owner=OWNER,
                      deadline=env.now + 5000)
    await env.wait_until(lambda: is_resident(env, waiting[0]), 100)
    assert not is_resident(env, guarded[0])
    assert install_cycles(env, waiting[0])[0] > result_cycles(env, moved)[0]

    # the EXPIRE of the line releases it
    await prefetch(env, guarded[1])
    stale_stop(env, waiting[1])
    assert await blocked(waiting[1], 150), "a miss evicted a protected line"
    expire = env.issue(OP_EXPIRE, guarded[1], deadline=env.now + 900)
    await env.wait_until(lambda: is_resident(env, waiting[1]), 100)
    assert install_cycles(env, waiting[1])[0] > result_cycles(env, expire)[0]
    assert env.events_seen == 1

    # A line whose EXPIRE never comes is released more than 2,048 and at most
    # 3,072 cycles after it was protected
    await prefetch(env, guarded[2])
    protected = install_cycles(env, guarded[2])[0]
    stale_stop(env, waiting[2])
    await env.wait_until(lambda: is_resident(env, waiting[2]), 3200)
    age = install_cycles(env, waiting[2])[0] - protected
    dut._log.info(f"protection without EXPIRE lasted {age} cycles")
    assert 2048 < age <= 3072 + 8, f"released after {age} cycles"

    env.hold_replays.clear()
    await env.drain()


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_after_hit(dut):
    env = await started(dut, read_latency=15)
    blocks = same_set(env, 1, 4)
    for block in blocks:
        env.load_block(block, mixed_block(env, 900))

    # A RESTART moves the minimum of a prefetched line, which ends its
    # protection. The next prefetch finds every miss register free and must be
    # read and held, whichever slot phase it is offered in.
    for gap, (first, second) in zip((20, 21), (blocks[:2], blocks[2:])):
        await prefetch(env, first)
        moved = env.issue(OP_RESTART, first, offset=0, gen=GEN, owner=OWNER,
                          deadline=env.now + 5000)
        await env.wait_until(lambda: results_of(env, moved), 100)
        assert results_of(env, moved) == [RES_DONE], "the RESTART missed its prefetched line"
        for _ in range(gap):
            await RisingEdge(dut.clk)
        env.prefetches.append(second)
        await env.wait_until(lambda: second in held_now(env), 400)
        for block in (first, second):
            taken = [item for kind, _, item in env.log if kind == "prefetch"].count(block)
            reads = [item for kind, _, item in env.log if kind == "ar"].count(block)
            assert taken == 1 and reads == 1, f"block {block}: {taken} prefetches, {reads} reads"
    notices = [item for kind, _, item in env.log if kind == "fill"]
    assert notices == blocks[:1] + blocks[2:3], f"fill notices {notices}"
    await env.drain()


# ----------------------------------------------------------------------------
# Evictions, writebacks and strobes
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_evictions(dut):
    env = await started(dut, read_latency=25, write_latency=40)
    env.w_ready_chance = 0.6
    blocks = same_set(env, 0, 8)
    for block in blocks:
        env.load_block(block, mixed_block(env, 200))
    dirty = set()
    for number, block in enumerate(blocks):
        if number % 2 == 0:
            env.issue(OP_STOP, block, offset=2, gen=GEN, owner=OWNER)
            env.issue(OP_HARVEST, block)
            dirty.add(block)
        else:
            stale_stop(env, block, 2)
        await env.drain()

        # Memory changes under a resident line in an entry that the line never
        # writes. A writeback with full strobes would undo it.
        if number < 4:
            changed = env.model.entries(block)[0].copy()
            changed.tag ^= 0xFFF
            env.model.entries(block)[0] = changed
            address = env.block_address(block)
            env.ram.write(address, changed.encode().to_bytes(8, "little"))

    await env.drain()
    written = [item[2] for item in env.events("aw")]
    assert written, "no writeback"
    assert set(written) <= dirty, f"clean blocks written back: {set(written) - dirty}"
    assert len(written) == len(set(written))
    env.check_memory(blocks)

    # entry 0 is never written, so no strobe covers its bytes
    assert any(strb for _, _, strb in env.events("w"))
    for _, _, strb in env.events("w"):
        for first in range(0, 64, env.geo.block_bytes):
            assert (strb >> first) & 0xFF == 0, f"strobes {strb:#x} cover entry 0"


@watchdog.test(WATCHDOG_CYCLES)
async def test_writeback_outstanding(dut):
    await writeback_outstanding(dut, error=False)


@watchdog.test(WATCHDOG_CYCLES)
async def test_writeback_outstanding_slverr(dut):
    await writeback_outstanding(dut, error=True)


async def writeback_outstanding(dut, error):
    env = await started(dut, read_latency=20, write_latency=300)
    victim = same_set(env, 1, 1)[0]
    others = same_set(env, 1, 6)[1:]
    for block in [victim] + others:
        env.load_block(block, mixed_block(env, 500))
    if error:
        env.wb_errors.add(victim)
        env.fill_errors.add(others[0])

    env.issue(OP_STOP, victim, offset=0, gen=GEN, owner=OWNER)
    await env.drain(2000)

    assert await evict_by_set(env, victim, others), "victim never written back"

    # the miss must wait for the write response of its own writeback
    back = env.issue(OP_STOP, victim, offset=2, gen=GEN, owner=OWNER)
    await env.drain(4000)
    assert results_of(env, back) == [RES_PARKED, RES_DONE]
    response = [item[1] for item in env.events("b") if item[2] == victim][0]
    if error:
        # the failed write fences the block: its timers leave as LOST events,
        # the waiting miss is dropped without a read and its replay is FENCED
        assert statuses_of(env, back)[-1] == ST_FENCED
        assert len(reads_of(env, victim)) == 1, "fenced block read again"
        assert (ERR_WRITEBACK, victim) in env.errors_seen
        assert (ERR_FILL, others[0]) in env.errors_seen
        armed = sum(1 for entry in env.evicted_rows[victim] if entry.state == ENT_ARMED)
        lost = lost_in(env, victim)
        assert len(lost) == armed and armed > 0, f"{len(lost)} LOST events, {armed} ARMED"
        env.check_memory(others[1:])
        return
    assert result_cycles(env, back)[0] < response, "the miss came after the write response"
    reads = [item[1] for item in env.events("ar") if item[2] == victim]
    assert len(reads) == 2 and reads[1] > response, \
        f"refill read at {reads[1]} before the write response at {response}"
    env.check_memory([victim] + others)


# ----------------------------------------------------------------------------
# Events
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_event_backpressure(dut):
    env = await started(dut, read_latency=20)
    block = 5
    deadline = env.now + 77
    entries = [armed(deadline, tag=offset) if offset % 3 else armed(deadline + 1)
               for offset in range(env.geo.d)]
    env.load_block(block, entries)
    stale_stop(env, block)
    await env.drain()

    env.room = 0
    env.offer_expire_anyway = True
    expire = env.issue(OP_EXPIRE, block, deadline=deadline)
    for _ in range(60):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert not results_of(env, expire), "EXPIRE taken without event room"

    env.room = 1
    env.event_ready_chance = 0.3
    env.issue(OP_EXPIRE, block, deadline=deadline + 1)
    await env.drain()
    assert env.events_seen == env.geo.d
    assert results_of(env, expire) == [RES_DONE]


# ----------------------------------------------------------------------------
# Random traffic, prefetches and reset
# ----------------------------------------------------------------------------


async def random_traffic(env, blocks, count):
    rng = env.rng
    claimed = set()
    for _ in range(count):
        block = rng.choice(blocks)
        choice = rng.random()
        entries = env.model.entries(block)
        if choice < 0.15:
            env.issue(OP_HARVEST, block)
        elif choice < 0.35:
            reserved = [o for o, e in enumerate(entries)
                        if e.state == ENT_RESERVED and (block, o) not in claimed]
            if reserved:
                offset = rng.choice(reserved)
                claimed.add((block, offset))
                env.issue(OP_START, block, offset=offset, gen=rng.randrange(4096), owner=OWNER,
                          deadline=env.now + rng.randrange(1, 40), gate=1,
                          gate_id=rng.randrange(64))
        elif choice < 0.6:
            offset = rng.randrange(env.geo.d)
            entry = entries[offset]
            env.issue(OP_STOP, block, offset=offset, gen=entry.gen, owner=entry.owner)
        elif choice < 0.8:
            offset = rng.randrange(env.geo.d)
            entry = entries[offset]
            env.issue(OP_RESTART, block, offset=offset, gen=entry.gen,
                      owner=entry.owner if rng.random() < 0.8 else OWNER + 1,
                      deadline=env.now + rng.randrange(1, 40))
        elif choice < 0.95:
            deadlines = [e.deadline for e in entries if e.state == ENT_ARMED]
            target = rng.choice(deadlines) if deadlines else env.now
            env.issue(OP_EXPIRE, block, deadline=target)
        else:
            env.prefetches.append(block)
        for _ in range(rng.randrange(0, 6)):
            await RisingEdge(env.dut.clk)


@watchdog.test(WATCHDOG_CYCLES)
async def test_random(dut):
    env = await started(dut, read_latency=60, write_latency=90)
    env.event_ready_chance = 0.7
    env.w_ready_chance = 0.8
    blocks = list(range(3 * env.geo.cache_blocks // 2))
    for block in blocks:
        env.load_block(block, mixed_block(env, 5 + block % 7))
    await random_traffic(env, blocks, 600)
    await env.drain(40000)
    env.check_memory(blocks)


@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_mid_traffic(dut):
    env = await started(dut, read_latency=40, write_latency=40)
    blocks = list(range(env.geo.cache_blocks + 4))
    for block in blocks:
        env.load_block(block, mixed_block(env, 20))
    await random_traffic(env, blocks, 150)
    await env.reset()

    # the unit starts clean: reload the model from memory and offer an
    # operation in the first cycle out of reset
    for block in blocks:
        env.model.load(block, env.memory_entries(block), env.now)
    stale_stop(env, blocks[0])
    await random_traffic(env, blocks, 150)
    await env.drain(40000)
    env.check_memory(blocks)


@watchdog.test(WATCHDOG_CYCLES)
async def test_miss_throughput(dut):
    env = await started(dut, read_latency=200, write_latency=200)
    rng = env.rng
    count = 200
    blocks = [rng.randrange(env.geo.blocks) for _ in range(count)]
    for block in set(blocks):
        env.load_block(block, mixed_block(env, 5))
    ops = {id(stale_stop(env, block)) for block in blocks}
    begin = env.cycle
    await env.drain(60000)

    # Throughput is taken between the first and the last completion, which
    # leaves out the latency of the first fill and nothing else
    done = sorted(cycle for op, code, _, cycle in env.results
                  if id(op) in ops and code == RES_DONE)
    misses = len(env.events("ar"))
    span = done[-1] - done[0]
    per_miss = span / (misses - 1)
    dut._log.info(f"{count} commands, {misses} misses: {span} cycles from the first to the last "
                  f"completion, {per_miss:.2f} cycles per miss, {done[-1] - begin} in all")

    # the budget holds at the measurement geometry
    if env.geo.d == 8 and env.geo.cache_blocks == 4:
        assert per_miss <= 16, f"{per_miss:.2f} cycles per miss"


# ----------------------------------------------------------------------------
# Fences, fence clear, sweep and rebuild
# ----------------------------------------------------------------------------


async def fenced_block(env, block, entries):
    """A block fenced by a failed fill under a parked STOP."""
    env.load_block(block, entries)
    env.fill_errors.add(block)
    stop = env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER)
    await env.drain()
    assert results_of(env, stop) == [RES_PARKED, RES_DONE]
    assert statuses_of(env, stop)[-1] == ST_FENCED
    assert (ERR_FILL, block) in env.errors_seen
    assert block in env.model.fenced


@watchdog.test(WATCHDOG_CYCLES)
async def test_fill_error_fence(dut):
    env = await started(dut, read_latency=30)
    block = 6
    await fenced_block(env, block, mixed_block(env, 40))
    reads = len(reads_of(env, block))
    fences = len(env.fences)

    # every later operation completes at once and touches nothing; a START
    # leaves as a LOST event and the markers still return
    restart = env.issue(OP_RESTART, block, offset=2, gen=GEN, owner=OWNER, deadline=env.now + 9,
                        gate=1, gate_id=12)
    expire = env.issue(OP_EXPIRE, block, deadline=env.now + 42)
    harvest = env.issue(OP_HARVEST, block)
    start = env.issue(OP_START, block, offset=1, gen=77, owner=OWNER, deadline=env.now + 300,
                      tag=0x321, gate=1, gate_id=13)
    sweep = env.issue(OP_SWEEP, block, owner=OWNER)
    rebuild = env.issue(OP_REBUILD, block)
    env.prefetches.append(block)
    await env.drain()
    for op in (restart, expire, harvest, start, sweep, rebuild):
        assert results_of(env, op) == [RES_DONE], f"{op['kind']} answered {results_of(env, op)}"
        assert statuses_of(env, op) == [ST_FENCED]
    assert len(reads_of(env, block)) == reads, "a fenced block was read"
    assert len(env.fences) == fences, "fenced again without an error"
    lost = [item for item in env.log if item[0] == "lost"]
    assert lost == [lost[0]] and lost[0][2] == block * env.geo.d + 1, "START was not lost"

    # a failed prefetch fences its block too
    other = 9
    env.load_block(other, mixed_block(env, 60))
    env.fill_errors.add(other)
    env.prefetches.append(other)
    await env.wait_until(lambda: (ERR_FILL, other) in env.errors_seen, 500)
    await env.drain()
    stop = env.issue(OP_STOP, other, offset=0, gen=GEN, owner=OWNER)
    await env.drain()
    assert results_of(env, stop) == [RES_DONE] and statuses_of(env, stop) == [ST_FENCED]


@watchdog.test(WATCHDOG_CYCLES)
async def test_handover_fenced(dut):
    """A STOP with handover of a fenced block answers FENCED and returns its
    credit with no slot, whether it parked on the failed fill or came later.
    After the fence clear a STOP hands a slot over again."""
    env = await started(dut, read_latency=30)
    block = 5
    env.load_block(block, mixed_block(env, 40))
    env.fill_errors.add(block)
    stop = env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER, handover=1)
    await env.drain()
    assert results_of(env, stop) == [RES_PARKED, RES_DONE]
    assert statuses_of(env, stop)[-1] == ST_FENCED
    later = env.issue(OP_STOP, block, offset=2, gen=GEN, owner=OWNER, handover=1)
    await env.drain()
    assert results_of(env, later) == [RES_DONE] and statuses_of(env, later) == [ST_FENCED]
    assert not env.handed, f"slots handed over from a fenced block: {env.handed}"

    env.fill_errors.discard(block)
    clear = env.issue(OP_FENCE_CLEAR, block)
    await env.drain()
    assert statuses_of(env, clear)[-1] == ST_OK
    env.harvested.clear()
    env.issue(OP_HARVEST, block)
    await env.drain()
    assert env.harvested, "no slot harvested after the fence clear"
    _, offset, old = env.harvested[0]
    gen = (old + 1) & 0xFFF
    env.issue(OP_START, block, offset=offset, gen=gen, owner=OWNER, deadline=env.now + 500, tag=1)
    again = env.issue(OP_STOP, block, offset=offset, gen=gen, owner=OWNER, handover=1)
    await env.drain()
    assert statuses_of(env, again)[-1] == ST_OK
    assert len(env.handed) == 1 and env.handed[0][0] == block, f"handed {env.handed}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_fence_clear(dut):
    env = await started(dut, read_latency=30)

    # not fenced: no effect, no read
    plain = 7
    env.load_block(plain, mixed_block(env, 50))
    clear = env.issue(OP_FENCE_CLEAR, plain)
    await env.drain()
    assert results_of(env, clear) == [RES_DONE] and statuses_of(env, clear) == [ST_OK]
    assert not reads_of(env, plain)

    # fenced, and the refill fails again: still fenced, reported again
    block = 3
    await fenced_block(env, block, mixed_block(env, 40))
    again = env.issue(OP_FENCE_CLEAR, block)
    await env.drain()
    assert results_of(env, again) == [RES_PARKED, RES_DONE]
    assert statuses_of(env, again)[-1] == ST_FENCED
    assert env.errors_seen.count((ERR_FILL, block)) == 2
    assert block in env.model.fenced

    # fenced, and memory answers: every ARMED entry leaves as LOST, ARMED and
    # RESERVED entries turn FREE with their generations, and the block is
    # unfenced with its recount
    entries = mixed_block(env, 40)
    entries[1] = Entry(state=ENT_RESERVED, gen=31)
    env.model.blocks[block][1] = entries[1].copy()
    env.ram.write(env.block_address(block), env.model.row_bytes(block))
    env.fill_errors.discard(block)
    clear = env.issue(OP_FENCE_CLEAR, block)
    await env.drain()
    stop = env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER)
    await env.drain()
    assert results_of(env, clear) == [RES_PARKED, RES_DONE] and statuses_of(env, clear) == [
        ST_OK, ST_OK]
    assert statuses_of(env, stop)[-1] == ST_STALE, \
        f"a cleared timer was stopped: {results_of(env, stop)} {statuses_of(env, stop)}"
    armed = sum(1 for entry in entries if entry.state == ENT_ARMED)
    lost = [item for item in env.log if item[0] == "lost" and item[2] // env.geo.d == block]
    assert len(lost) == armed
    assert ("clear", block) in [(kind, item) for kind, _, item in env.fences]
    assert block not in env.model.fenced
    assert all(entry.state in (ENT_FREE, ENT_UNWRITTEN) for entry in env.model.entries(block))

    # the cleared line is written back dirty when evicted
    for other in same_set(env, block % (env.geo.cache_blocks // 4), 4):
        env.load_block(other, mixed_block(env, 70))
        stale_stop(env, other)
    await env.drain()
    env.check_memory([block])


@watchdog.test(WATCHDOG_CYCLES)
async def test_sweep_rebuild(dut):
    env = await started(dut, read_latency=30)
    block = 4
    entries = [armed(env.now + 20 + offset, owner=OWNER + offset % 2, tag=offset)
               for offset in range(env.geo.d)]
    env.load_block(block, entries)

    # SWEEP that misses parks and frees the owner's timers on its replay
    sweep = env.issue(OP_SWEEP, block, owner=OWNER)
    await env.drain()
    assert results_of(env, sweep) == [RES_PARKED, RES_DONE]
    outcome = env.outcomes[id(sweep)]
    assert outcome.freed == (env.geo.d + 1) // 2 and outcome.update["upd"] == 1

    # SWEEP of an owner with no timers changes nothing
    empty = env.issue(OP_SWEEP, block, owner=OWNER + 7)
    await env.drain()
    assert env.outcomes[id(empty)].freed == 0 and env.outcomes[id(empty)].update is None

    # REBUILD sends the minimum even though it did not change
    before = env.updates_seen
    rebuild = env.issue(OP_REBUILD, block)
    await env.drain()
    assert results_of(env, rebuild) == [RES_DONE]
    assert env.updates_seen == before + 1
    update = env.outcomes[id(rebuild)].update
    assert update["upd"] == 1 and update["valid"] == 1 and update["slot"] == block * env.geo.d + 1

    # REBUILD of an empty block sends an invalid minimum
    for offset in range(1, env.geo.d, 2):
        env.issue(OP_STOP, block, offset=offset, gen=GEN, owner=OWNER + 1)
    rebuild = env.issue(OP_REBUILD, block)
    await env.drain()
    assert env.outcomes[id(rebuild)].update["valid"] == 0


@watchdog.test(WATCHDOG_CYCLES)
async def test_lost_start_backpressure(dut):
    """STARTs into a fenced block while the event queue stalls: each leaves
    as one LOST event and none is retried. Their number stays within the
    writeback buffer, whose room alone may retry a LOST START."""
    env = await started(dut, read_latency=30)
    block = 10
    await fenced_block(env, block, mixed_block(env, 40))
    env.event_ready_chance = 0.05
    starts = [env.issue(OP_START, block, offset=offset, gen=100 + offset, owner=OWNER,
                        deadline=env.now + 500 + offset, tag=offset, gate=1, gate_id=offset)
              for offset in range(min(env.geo.d, WB_ENTRIES))]
    await env.drain(20000)
    for op in starts:
        assert results_of(env, op) == [RES_DONE]
    lost = [item for item in env.log if item[0] == "lost"]
    assert len(lost) == len(starts)


def lost_slots(env):
    return [item[2] for item in env.log if item[0] == "lost"]


def lost_in(env, block):
    return [item for item in env.log if item[0] == "lost" and item[2] // env.geo.d == block]


def written_back(env, block):
    return block in [item[2] for item in env.events("aw")]


async def evict_by_set(env, victim, others):
    """Stale STOPs of the other blocks of the victim's set, round after
    round, until the dirty victim is written back. Returns whether it was."""
    for _ in range(6):
        ops = [stale_stop(env, block) for block in others]
        await env.wait_until(lambda: written_back(env, victim)
                             or results_of(env, ops[-1])[-1:] == [RES_DONE], 2000)
        if written_back(env, victim):
            break
    return written_back(env, victim)


async def harvest_all(env, block):
    """Harvests until every FREE entry of the block is reserved, and returns
    the generation reported for each slot."""
    env.harvested.clear()
    for _ in range(env.geo.d // 4 + 1):
        env.issue(OP_HARVEST, block)
        await env.drain()
    return {offset: gen for item, offset, gen in env.harvested if item == block}


async def clear_fence(env, block):
    env.fill_errors.discard(block)
    env.wb_errors.discard(block)
    clear = env.issue(OP_FENCE_CLEAR, block)
    await env.drain()
    assert statuses_of(env, clear)[-1] == ST_OK
    assert block not in env.model.fenced
    return clear


@watchdog.test(WATCHDOG_CYCLES)
async def test_lost_start_generation(dut):
    """A START lost at a fill fence took the generation after its RESERVED
    entry's. Its entry goes to memory, RESERVED with that generation, under
    the strobes of that entry alone. After the fence clear the harvest
    reports the START's generation, so the allocator's next handle of the
    slot is one beyond the LOST one, and a slot that was only reserved keeps
    its old generation."""
    env = await started(dut, read_latency=30)
    block = 11
    entries = mixed_block(env, 40)
    entries[1] = Entry(state=ENT_RESERVED, gen=40)
    entries[3] = Entry(state=ENT_RESERVED, gen=4095)
    await fenced_block(env, block, entries)
    start = env.issue(OP_START, block, offset=1, gen=41, owner=OWNER, deadline=env.now + 500,
                      tag=0x77, gate=1, gate_id=3)
    await env.drain()
    assert results_of(env, start) == [RES_DONE]
    assert lost_slots(env) == [block * env.geo.d + 1], f"LOST events {lost_slots(env)}"
    memory = env.memory_entries(block)
    assert (memory[1].state, memory[1].gen) == (ENT_RESERVED, 41), f"slot 1 in memory {memory[1]}"
    assert (memory[3].state, memory[3].gen) == (ENT_RESERVED, 4095), "slot 3 was written"

    await clear_fence(env, block)
    reported = await harvest_all(env, block)
    assert reported.get(1) == 41, f"slot 1 harvested with generation {reported.get(1)}, 41 expected"
    assert reported.get(3) == 4095, \
        f"slot 3 harvested with generation {reported.get(3)}, 4095 expected"


@watchdog.test(WATCHDOG_CYCLES)
async def test_lost_start_two_in_block(dut):
    """Two STARTs lost at one fenced block, with the fence clear right behind
    them and slow write responses. The refill must wait for both writes, not
    only the first, and then frees both slots with the STARTs' generations."""
    env = await started(dut, read_latency=30)
    block = 13
    entries = mixed_block(env, 40)
    entries[1] = Entry(state=ENT_RESERVED, gen=7)
    entries[2] = Entry(state=ENT_RESERVED, gen=300)
    await fenced_block(env, block, entries)
    env.write_latency = 300
    env.fill_errors.discard(block)
    first = env.issue(OP_START, block, offset=1, gen=8, owner=OWNER, deadline=env.now + 400, tag=1)
    second = env.issue(OP_START, block, offset=2, gen=301, owner=OWNER + 1,
                       deadline=env.now + 900, tag=2)
    clear = env.issue(OP_FENCE_CLEAR, block)
    await env.drain()
    assert results_of(env, first) == [RES_DONE] and results_of(env, second) == [RES_DONE]
    assert results_of(env, clear) == [RES_PARKED, RES_DONE]
    ours = [slot for slot in lost_slots(env) if slot in (block * env.geo.d + 1, block * env.geo.d + 2)]
    assert sorted(ours) == [block * env.geo.d + 1, block * env.geo.d + 2], f"LOST events {ours}"
    assert env.start_writes == [(block, 1, 8), (block, 2, 301)]
    responses = [item[1] for item in env.events("b") if item[2] == block]
    assert len(responses) == 2, f"{len(responses)} writes of the block"
    refill = reads_of(env, block)[-1]
    assert refill > max(responses), \
        f"refill read at {refill} before the write responses at {responses}"
    reported = await harvest_all(env, block)
    assert (reported.get(1), reported.get(2)) == (8, 301), f"harvested {reported}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_lost_start_writeback_full(dut):
    """A START lost at a fence while every writeback entry waits for a slow
    write response is retried, and runs once a response frees an entry."""
    env = await started(dut, read_latency=20)
    block = 3
    entries = mixed_block(env, 40)
    entries[1] = Entry(state=ENT_RESERVED, gen=500)
    await fenced_block(env, block, entries)

    # dirty victims fill the writeback buffer
    env.write_latency = 3000
    others = same_set(env, block, 4 + WB_ENTRIES + 2)
    for other in others:
        env.load_block(other, mixed_block(env, 600))
    for other in others:
        env.issue(OP_RESTART, other, offset=0, gen=GEN, owner=OWNER, deadline=env.now + 700)
    await env.wait_until(lambda: len(env.events("evict")) >= WB_ENTRIES, 4000)
    await env.wait_until(lambda: len(env.events("aw")) >= WB_ENTRIES, 1000)

    start = env.issue(OP_START, block, offset=1, gen=501, owner=OWNER, deadline=env.now + 800,
                      tag=9)
    await env.wait_until(lambda: RES_RETRY in results_of(env, start), 500)
    env.write_latency = 20
    await env.drain(10000)
    codes = results_of(env, start)
    assert codes[0] == RES_RETRY and codes[-1] == RES_DONE, f"START answered {codes}"
    assert lost_slots(env) == [block * env.geo.d + 1]
    first_response = min(item[1] for item in env.events("b"))
    assert result_cycles(env, start)[-1] > first_response, "the START ran on a full buffer"
    await clear_fence(env, block)
    reported = await harvest_all(env, block)
    assert reported.get(1) == 501, f"slot 1 harvested with generation {reported.get(1)}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_lost_start_write_error(dut):
    """The write of a LOST START's entry gets SLVERR. The block, fenced
    already, is reported for a writeback error and stays fenced, no further
    event is sent, and after software zeroes the block the clear works."""
    env = await started(dut, read_latency=30)
    block = 14
    entries = mixed_block(env, 40)
    entries[1] = Entry(state=ENT_RESERVED, gen=60)
    await fenced_block(env, block, entries)
    env.wb_errors.add(block)
    start = env.issue(OP_START, block, offset=1, gen=61, owner=OWNER, deadline=env.now + 500,
                      tag=4, gate=1, gate_id=5)
    await env.drain()
    assert results_of(env, start) == [RES_DONE]
    assert lost_slots(env) == [block * env.geo.d + 1], f"LOST events {lost_slots(env)}"
    assert (ERR_WRITEBACK, block) in env.errors_seen
    assert block in env.model.fenced
    stop = env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER)
    await env.drain()
    assert statuses_of(env, stop) == [ST_FENCED]

    env.load_block(block, [Entry() for _ in range(env.geo.d)])
    await clear_fence(env, block)
    reported = await harvest_all(env, block)
    assert reported and set(reported.values()) == {0}, f"harvested {reported}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_lost_start_clear_ahead(dut):
    """A fence clear ordered ahead of a START frees the START's RESERVED
    slot. The START is delivered LOST and writes its generation into the
    FREE entry of the line, with no change of the free count, and the entry
    reaches memory at eviction."""
    env = await started(dut, read_latency=30)
    block = 15
    entries = mixed_block(env, 40)
    entries[1] = Entry(state=ENT_RESERVED, gen=90)
    await fenced_block(env, block, entries)
    env.fill_errors.discard(block)
    clear = env.issue(OP_FENCE_CLEAR, block)
    start = env.issue(OP_START, block, offset=1, gen=91, owner=OWNER, deadline=env.now + 500,
                      tag=6, gate=1, gate_id=7)
    await env.drain()
    assert results_of(env, clear) == [RES_PARKED, RES_DONE]
    assert statuses_of(env, clear)[-1] == ST_OK
    assert results_of(env, start)[-1] == RES_DONE
    assert block * env.geo.d + 1 in lost_slots(env), f"LOST events {lost_slots(env)}"
    assert not env.start_writes, "a START of an unfenced block was written through the buffer"
    assert env.outcomes[id(start)].count is None, "a LOST START changed the free count"
    entry = env.model.entries(block)[1]
    assert (entry.state, entry.gen) == (ENT_FREE, 91)

    for other in same_set(env, block, 12):
        env.load_block(other, mixed_block(env, 70))
        stale_stop(env, other)
        await env.drain()
        if not is_resident(env, block):
            break
    assert not is_resident(env, block), "block not evicted"
    env.check_memory([block])
    memory = env.memory_entries(block)
    assert (memory[1].state, memory[1].gen) == (ENT_FREE, 91), f"slot 1 in memory {memory[1]}"
    reported = await harvest_all(env, block)
    assert reported.get(1) == 91, f"slot 1 harvested with generation {reported.get(1)}"


@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_clears_fences(dut):
    """A reset clears every fence. An operation offered in the first cycle
    after reset waits for the walk and then reads its block."""
    env = await started(dut, read_latency=30)
    block = 12
    await fenced_block(env, block, mixed_block(env, 40))
    env.fill_errors.clear()
    await env.reset()
    env.model.load(block, env.memory_entries(block), env.now)
    stop = env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER)
    await env.drain()
    assert results_of(env, stop) == [RES_PARKED, RES_DONE]
    assert statuses_of(env, stop) == [ST_OK, ST_OK], "a fence outlived the reset"


# ----------------------------------------------------------------------------
# Protocol model cases
# ----------------------------------------------------------------------------


@watchdog.test(WATCHDOG_CYCLES)
async def test_fence_clear_refill_error(dut):
    """PM-12. A fence clear of a block fenced by a fill error, with one ARMED
    and one RESERVED entry, whose refill is answered SLVERR: the clear
    completes, the block stays fenced, no LOST event is sent and the error
    is reported again, and a STOP still answers FENCED without a read. A
    second clear with the refill answered OKAY then delivers the one LOST
    event, frees both entries with their generations and unfences the block
    with its FREE count (PM-11), and the old handle answers STALE."""
    env = await started(dut, read_latency=30)
    block = 3
    entries = [Entry(state=ENT_FREE, gen=offset) for offset in range(env.geo.d)]
    entries[0] = armed(env.now + 40, tag=0x1C3)
    entries[1] = Entry(state=ENT_RESERVED, gen=31)
    await fenced_block(env, block, entries)
    reads = len(reads_of(env, block))

    failed = env.issue(OP_FENCE_CLEAR, block)
    await env.drain()
    assert results_of(env, failed) == [RES_PARKED, RES_DONE], results_of(env, failed)
    assert statuses_of(env, failed)[-1] == ST_FENCED
    assert len(reads_of(env, block)) == reads + 1, "the clear did not refill the block once"
    assert env.errors_seen.count((ERR_FILL, block)) == 2, env.errors_seen
    assert block in env.model.fenced and not lost_in(env, block)
    assert not [item for kind, _, item in env.fences if kind == "clear"], env.fences
    stop = env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER)
    await env.drain()
    assert results_of(env, stop) == [RES_DONE] and statuses_of(env, stop) == [ST_FENCED]
    assert len(reads_of(env, block)) == reads + 1, "a STOP read the fenced block"

    env.fill_errors.discard(block)
    clear = env.issue(OP_FENCE_CLEAR, block)
    await env.drain()
    assert results_of(env, clear) == [RES_PARKED, RES_DONE], results_of(env, clear)
    assert statuses_of(env, clear)[-1] == ST_OK
    assert len(lost_in(env, block)) == 1, f"LOST events {lost_in(env, block)}"
    assert [item for kind, _, item in env.fences if kind == "clear"] == [block]
    assert block not in env.model.fenced
    assert [(entry.state, entry.gen) for entry in env.model.entries(block)[:2]] == \
        [(ENT_FREE, GEN), (ENT_FREE, 31)]
    old = env.issue(OP_STOP, block, offset=0, gen=GEN, owner=OWNER)
    await env.drain()
    assert statuses_of(env, old)[-1] == ST_STALE, statuses_of(env, old)

    # the cleared row reaches memory with its generations
    for other in same_set(env, block, 12):
        env.load_block(other, mixed_block(env, 70))
        stale_stop(env, other)
        await env.drain()
        if not is_resident(env, block):
            break
    assert not is_resident(env, block), "cleared block not evicted"
    env.check_memory([block])


@watchdog.test(WATCHDOG_CYCLES)
async def test_lost_start_each_fence(dut):
    """PM-13. A START into the RESERVED slot of a block fenced by a fill
    error, and one into a block fenced by a writeback error. Neither reads
    its block, and each is delivered as one LOST event with its own
    deadline, owner, tag and handle."""
    env = await started(dut, read_latency=20, write_latency=100)

    # fenced by a fill error
    filled = 6
    entries = mixed_block(env, 40)
    entries[1] = Entry(state=ENT_RESERVED, gen=40)
    await fenced_block(env, filled, entries)
    reads = len(reads_of(env, filled))
    start = env.issue(OP_START, filled, offset=1, gen=41, owner=OWNER + 1,
                      deadline=env.now + 300, tag=0x2A1, gate=1, gate_id=9)
    await env.drain()
    assert results_of(env, start) == [RES_DONE] and statuses_of(env, start) == [ST_FENCED]
    assert len(reads_of(env, filled)) == reads, "a START read a block fenced by its fill"
    assert [item[2] for item in lost_in(env, filled)] == [filled * env.geo.d + 1]

    # fenced by a writeback error
    victim = same_set(env, 1, 1)[0]
    others = same_set(env, 1, 6)[1:]
    entries = mixed_block(env, 500)
    entries[1] = Entry(state=ENT_RESERVED, gen=70)
    env.load_block(victim, entries)
    for block in others:
        env.load_block(block, mixed_block(env, 500))
    env.wb_errors.add(victim)
    env.issue(OP_STOP, victim, offset=0, gen=GEN, owner=OWNER)
    await env.drain(2000)
    await evict_by_set(env, victim, others)
    await env.wait_until(lambda: (ERR_WRITEBACK, victim) in env.errors_seen, 2000)
    await env.drain()
    env.wb_errors.discard(victim)
    armed_lost = len(lost_in(env, victim))
    assert armed_lost > 0, "the failed writeback delivered no LOST event; test is void"
    reads = len(reads_of(env, victim))
    start = env.issue(OP_START, victim, offset=1, gen=71, owner=OWNER + 2,
                      deadline=env.now + 900, tag=0x3B2, gate=1, gate_id=10)
    await env.drain()
    assert results_of(env, start) == [RES_DONE] and statuses_of(env, start) == [ST_FENCED]
    assert len(reads_of(env, victim)) == reads, "a START read a block fenced by its writeback"
    assert [item[2] for item in lost_in(env, victim)][armed_lost:] == [victim * env.geo.d + 1]


@watchdog.test(WATCHDOG_CYCLES)
async def test_fence_clear_mshr_pool(dut):
    """PM-15. With the 14 command MSHRs open and the two held ones free, a
    fence clear of a fenced block is answered RES_RETRY and reads nothing,
    and the two EXPIRE misses issued next still open the held MSHRs. Once
    the reads return, the clear runs."""
    env = await started(dut, read_latency=30)
    pool = pool_of(dut)
    fenced = 5
    await fenced_block(env, fenced, mixed_block(env, 40))
    env.fill_errors.discard(fenced)
    reads = len(reads_of(env, fenced))
    commands = [10 + n for n in range(14)]
    expires = [30, 31]
    for block in commands + expires:
        env.load_block(block, mixed_block(env, 300))
    env.hold_reads = True

    ops = [stale_stop(env, block) for block in commands]
    await env.wait_until(lambda: all(results_of(env, op) for op in ops), 400)
    for op in ops:
        assert results_of(env, op) == [pool.miss(OP_STOP, op["block"])], results_of(env, op)

    clear = env.issue(OP_FENCE_CLEAR, fenced)
    await env.wait_until(lambda: results_of(env, clear), 400)
    assert results_of(env, clear) == [pool.miss(OP_FENCE_CLEAR, fenced)] == [RES_RETRY]
    late = [env.issue(OP_EXPIRE, block, deadline=env.now + 300) for block in expires]
    await env.wait_until(lambda: all(results_of(env, op) for op in late), 400)
    for op in late:
        assert results_of(env, op) == [pool.miss(OP_EXPIRE, op["block"])] == [RES_PARKED]
    for _ in range(40):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert block_reads(env)[-len(pool.reads):] == pool.reads, (block_reads(env), pool.reads)
    assert len(reads_of(env, fenced)) == reads, "the retried clear read its block"
    assert set(results_of(env, clear)) == {RES_RETRY}, results_of(env, clear)

    env.hold_reads = False
    await env.drain()
    assert results_of(env, clear)[-2:] == [RES_PARKED, RES_DONE], results_of(env, clear)
    assert statuses_of(env, clear)[-1] == ST_OK and fenced not in env.model.fenced


# ----------------------------------------------------------------------------
# Held prefetch fills
# ----------------------------------------------------------------------------

MS_HELD = 6


def mshr_states(env):
    """Block and state of every busy miss register, by index."""
    states = int(env.dut.u_lcache.u_mshr.state_q.value)
    blocks = int(env.dut.u_lcache.u_mshr.block_q.value)
    width = env.geo.block_bits
    table = {}
    for index in range(16):
        state = states >> (3 * index) & 7
        if state:
            table[index] = (blocks >> (width * index) & ((1 << width) - 1), state)
    return table


def held_now(env):
    return sorted(block for block, state in mshr_states(env).values() if state == MS_HELD)


def protected(env, block):
    protect = int(env.dut.u_lcache.u_tags.line_protect_q.value)
    return any(item == block and protect >> line & 1 for line, item in env.resident.items())


async def cycles(env, count):
    for _ in range(count):
        await RisingEdge(env.dut.clk)
    await ReadOnly()


async def prefetch_all(env, pool, listed):
    """Prefetches of (block, deadline) pairs, each taken."""
    for block, deadline in listed:
        env.prefetches.append((block, deadline))
        assert pool.prefetch(block, deadline)
    await env.wait_until(lambda: not env.prefetches and env.prefetch_current is None, 400)


async def park_commands(env, pool, blocks):
    ops = [stale_stop(env, block) for block in blocks]
    await env.wait_until(lambda: all(results_of(env, op) for op in ops), 800)
    for op in ops:
        assert results_of(env, op) == [pool.miss(OP_STOP, op["block"], env.now)], \
            (op["block"], results_of(env, op))
    return ops


async def answer_reads(env, pool, blocks):
    """Lets the reads of the blocks through, which must be the next in line."""
    env.read_credit += len(blocks)
    await env.wait_until(lambda: all(item in [b for k, _, b in env.log if k == "r"] for item in blocks),
                         env.read_latency + 400)
    await cycles(env, 20)
    return [pool.filled(block) for block in blocks]


@watchdog.test(WATCHDOG_CYCLES)
async def test_holds_every_free_mshr(dut):
    """Prefetched fills that nothing joined are held in as many registers as
    are free, and each EXPIRE that follows joins its own."""
    env = await started(dut, read_latency=30)
    pool = pool_of(dut)
    blocks = [20 + n for n in range(9)]
    for block in blocks:
        env.load_block(block, mixed_block(env, 300))
    env.hold_reads = True
    await prefetch_all(env, pool, [(block, env.now + 300) for block in blocks])
    verdicts = await answer_reads(env, pool, blocks)
    assert held_now(env) == sorted(pool.held), (held_now(env), pool.held, verdicts)
    assert sorted(pool.held) == blocks
    assert not installs(env), f"held fills were installed: {installs(env)}"

    env.hold_reads = False
    expires = [env.issue(OP_EXPIRE, block, deadline=env.now + 300) for block in blocks]
    await env.drain()
    for op in expires:
        assert results_of(env, op) == [RES_PARKED, RES_DONE], results_of(env, op)
    for block in blocks:
        assert len(reads_of(env, block)) == 1, f"block {block} read again"


@watchdog.test(WATCHDOG_CYCLES)
async def test_give_up_latest_first(dut):
    """Each EXPIRE that waits for a register makes one hold give up, the one
    listed for the latest deadline first, and the others stay held."""
    env = await started(dut, read_latency=30)
    pool = pool_of(dut)
    holds = [(40, 100), (41, 400), (42, 300), (43, 200)]
    commands = [10 + n for n in range(12)]
    expires = [60, 61, 62]
    for block in [item[0] for item in holds] + commands + expires:
        env.load_block(block, mixed_block(env, 500))
    env.hold_reads = True
    await prefetch_all(env, pool, [(block, env.now + lead) for block, lead in holds])
    await answer_reads(env, pool, [item[0] for item in holds])
    assert held_now(env) == sorted(pool.held), (held_now(env), pool.held)
    await park_commands(env, pool, commands)

    for number, block in enumerate(expires):
        op = env.issue(OP_EXPIRE, block, deadline=env.now + 500)
        await env.wait_until(lambda: results_of(env, op), 400)
        assert results_of(env, op) == [pool.miss(OP_EXPIRE, block, env.now)]
        await env.wait_until(lambda: len(installs(env)) > number, 400)
        await cycles(env, 30)
        pool.close(installs(env)[-1])
        assert installs(env) == pool.released, (installs(env), pool.released)
        assert held_now(env) == sorted(pool.held), (held_now(env), pool.held)
        assert block_reads(env) == pool.reads, (block_reads(env), pool.reads)
        for item in pool.released:
            assert not protected(env, item), f"block {item} gave up and was installed protected"
    assert pool.released == [41, 42, 43]

    env.hold_reads = False
    await env.drain()


@watchdog.test(WATCHDOG_CYCLES)
async def test_command_behind_reading_prefetches(dut):
    """A command finds no register free while every register that commands
    do not hold serves a prefetch still reading. The prefetch of the latest
    deadline is marked, drops its data when it arrives, and only then does
    its register read again, for the command."""
    env = await started(dut, read_latency=30)
    pool = pool_of(dut)
    commands = [10 + n for n in range(8)]
    listed = [(30 + n, 100 * (n + 1)) for n in range(8)]
    late = 50
    for block in commands + [item[0] for item in listed] + [late]:
        env.load_block(block, mixed_block(env, 300))
    env.hold_reads = True
    await prefetch_all(env, pool, [(block, env.now + lead) for block, lead in listed])
    await park_commands(env, pool, commands)
    await env.wait_until(lambda: len(block_reads(env)) == 16, 400)

    command = stale_stop(env, late)
    await env.wait_until(lambda: results_of(env, command), 400)
    assert results_of(env, command)[0] == pool.miss(OP_STOP, late, env.now) == RES_RETRY
    assert pool.marked == [37], pool.marked
    await cycles(env, 100)
    assert late not in block_reads(env), "a register was read again with its read out"

    # the prefetches' reads come back first, and the command takes the
    # register of the dropped one once its data has arrived
    verdicts = await answer_reads(env, pool, [item[0] for item in listed])
    assert verdicts == ["held"] * 7 + ["dropped"], verdicts
    await env.wait_until(lambda: late in block_reads(env), 400)
    arrived = [cycle for kind, cycle, block in env.log if kind == "r" and block == 37]
    assert arrived and arrived[0] < reads_of(env, late)[0]
    env.hold_reads = False
    await env.drain()
    assert not is_resident(env, 37) and 37 not in installs(env), "a dropped prefetch was installed"
    assert results_of(env, command)[-1] == RES_DONE
    assert sorted(held_now(env)) == [30 + n for n in range(7)]


def decide(env, pool, deadline):
    """The root decides the group of a deadline, or ends it with None."""
    env.group = deadline
    pool.group = deadline


@watchdog.test(WATCHDOG_CYCLES)
async def test_current_group_holds_kept(dut):
    """Holds of the group that the root has decided never give up while it
    is outstanding. A hold listed for a later deadline gives up to a command,
    even when that deadline is already due."""
    env = await started(dut, read_latency=30)
    pool = pool_of(dut)
    group = env.now - 5
    decide(env, pool, group)
    kept = [41, 43, 44]
    given = [(40, 0), (42, 200)]
    commands = [10 + n for n in range(11)]
    extra = [60, 61, 62]
    for block in kept + [item[0] for item in given] + commands + extra:
        env.load_block(block, mixed_block(env, 0))
    env.hold_reads = True
    await prefetch_all(env, pool, [(block, group) for block in kept]
                       + [(block, env.now + lead) for block, lead in given])
    await answer_reads(env, pool, kept + [item[0] for item in given])
    await park_commands(env, pool, commands)

    for number, block in enumerate(extra[:2]):
        op = stale_stop(env, block)
        await env.wait_until(lambda: results_of(env, op), 400)
        assert results_of(env, op)[0] == pool.miss(OP_STOP, block, env.now) == RES_RETRY
        await env.wait_until(lambda: len(installs(env)) > number, 400)
        assert installs(env) == pool.released, (installs(env), pool.released)
        pool.close(installs(env)[-1])
        await env.wait_until(lambda: len(results_of(env, op)) > 1, 400)
        assert results_of(env, op)[-1] == pool.miss(OP_STOP, block, env.now) == RES_PARKED
    assert pool.released == [42, 40], pool.released

    last = stale_stop(env, extra[2])
    await cycles(env, 300)
    assert results_of(env, last) and set(results_of(env, last)) == {RES_RETRY}
    assert pool.miss(OP_STOP, extra[2], env.now) == RES_RETRY
    assert pool.released == [42, 40], "a hold of the decided group gave up"
    assert held_now(env) == kept, held_now(env)

    env.hold_reads = False
    expires = [env.issue(OP_EXPIRE, block, deadline=group) for block in kept]
    await env.drain()
    decide(env, pool, None)
    for op in expires:
        assert results_of(env, op) == [RES_PARKED, RES_DONE], results_of(env, op)
    for block in kept:
        assert len(reads_of(env, block)) == 1, f"block {block} read again"


@watchdog.test(WATCHDOG_CYCLES)
async def test_due_hold_of_next_group_gives_up(dut):
    """Protocol model case 6.15. The group of T is outstanding while holds
    listed for later deadlines that are already due take every free register.
    They give up, latest first, to a command that finds no shared register
    and to a waiting EXPIRE of T, and the hold of T stays until its EXPIRE
    joins it."""
    env = await started(dut, read_latency=30)
    pool = pool_of(dut)
    group = env.now - 2
    decide(env, pool, group)
    kept = 43
    due = [(40, env.now), (41, env.now - 1)]
    commands = [10 + n for n in range(13)]
    stop_block, expire_block = 60, 62
    for block in [kept] + [item[0] for item in due] + commands + [stop_block, expire_block]:
        env.load_block(block, mixed_block(env, 0))
    env.hold_reads = True
    await prefetch_all(env, pool, [(kept, group)] + due)
    await answer_reads(env, pool, [kept] + [item[0] for item in due])
    await park_commands(env, pool, commands)
    assert held_now(env) == [40, 41, 43], held_now(env)

    stop = stale_stop(env, stop_block)
    await env.wait_until(lambda: results_of(env, stop), 400)
    assert results_of(env, stop)[0] == pool.miss(OP_STOP, stop_block, env.now) == RES_RETRY
    await env.wait_until(lambda: installs(env), 400)
    assert installs(env) == pool.released == [40], (installs(env), pool.released)
    pool.close(40)
    await env.wait_until(lambda: len(results_of(env, stop)) > 1, 400)
    assert results_of(env, stop)[-1] == pool.miss(OP_STOP, stop_block, env.now) == RES_PARKED

    expire = env.issue(OP_EXPIRE, expire_block, deadline=group)
    await env.wait_until(lambda: results_of(env, expire), 400)
    assert results_of(env, expire) == [pool.miss(OP_EXPIRE, expire_block, env.now)] == [RES_PARKED]
    await env.wait_until(lambda: len(installs(env)) > 1, 400)
    assert installs(env) == pool.released == [40, 41], (installs(env), pool.released)
    pool.close(41)
    await cycles(env, 30)
    assert held_now(env) == sorted(pool.held) == [kept], (held_now(env), pool.held)
    assert block_reads(env) == pool.reads, (block_reads(env), pool.reads)

    env.hold_reads = False
    join = env.issue(OP_EXPIRE, kept, deadline=group)
    await env.drain()
    decide(env, pool, None)
    assert results_of(env, join) == [RES_PARKED, RES_DONE], results_of(env, join)
    assert results_of(env, expire)[-1] == RES_DONE, results_of(env, expire)
    assert results_of(env, stop)[-1] == RES_DONE, results_of(env, stop)
    assert len(reads_of(env, kept)) == 1, "the hold of the group was read again"


@watchdog.test(WATCHDOG_CYCLES)
async def test_give_up_at_join(dut):
    """An EXPIRE waits for a register while a STOP of the hold chosen to give
    up joins it. The gap between them is swept so that one round meets the
    join in the cycle of the give-up. The hold then ends by the join alone,
    and the next candidate gives up instead."""
    env = await started(dut, read_latency=30)
    met = 0
    for gap in range(4):
        pool = pool_of(dut)
        blocks = spare_blocks(env, 17, set())
        chosen, other, waiting = blocks[:3]
        commands = blocks[3:]
        for block in [chosen, other] + commands + [waiting]:
            env.load_block(block, mixed_block(env, 500))
        env.hold_reads = True
        env.read_credit = 0
        await prefetch_all(env, pool, [(chosen, env.now + 400), (other, env.now + 300)])
        await answer_reads(env, pool, [chosen, other])
        await park_commands(env, pool, commands)

        coincided = []

        async def watch():
            while True:
                await RisingEdge(dut.clk)
                await ReadOnly()
                if int(dut.u_lcache.u_mshr.give_join.value):
                    coincided.append(env.cycle)

        # the gap is filled by STOPs that merge into command misses
        watcher = cocotb.start_soon(watch())
        expire = env.issue(OP_EXPIRE, waiting, deadline=env.now + 500)
        for number in range(gap):
            stale_stop(env, commands[number])
        joiner = stale_stop(env, chosen)
        await env.wait_until(lambda: results_of(env, joiner) and results_of(env, expire), 400)
        await cycles(env, 60)
        watcher.cancel()
        dut._log.info(f"gap {gap}: installs {installs(env)}, join met at {coincided}")
        if coincided:
            met += 1
            assert results_of(env, joiner)[0] == RES_PARKED
            assert sorted(installs(env)) == [chosen, other], installs(env)
            assert protected(env, chosen) and not protected(env, other)
        env.hold_reads = False
        await env.drain()
        assert results_of(env, joiner)[-1] == RES_DONE, results_of(env, joiner)
        assert results_of(env, expire) == [RES_PARKED, RES_DONE], results_of(env, expire)
        assert len(reads_of(env, chosen)) == 1, "the joined hold was read again"
        await env.reset()
    assert met, "no round met the join in the cycle of the give-up"


@watchdog.test(WATCHDOG_CYCLES)
async def test_prefetch_hit_protects(dut):
    """A prefetch of a block already on chip protects its line, which later
    misses in the set pass over."""
    env = await started(dut, read_latency=20)
    blocks = same_set(env, 1, 5)
    kept, others = blocks[0], blocks[1:]
    for block in blocks:
        env.load_block(block, mixed_block(env, 900))
    stale_stop(env, kept)
    await env.drain()
    assert is_resident(env, kept) and not protected(env, kept)
    env.prefetches.append((kept, env.now + 900))
    await env.drain()
    assert protected(env, kept), "a prefetch that hit left its line unprotected"
    assert len(reads_of(env, kept)) == 1, "a prefetch of a resident block read it"
    for block in others:
        stale_stop(env, block)
        await env.drain()
    assert is_resident(env, kept), "a miss evicted a line that a prefetch hit"


@watchdog.test(WATCHDOG_CYCLES)
async def test_fence_prefetch(dut):
    """A prefetch waiting behind a failing writeback of its block is dropped
    with the fence and never installs, while a hold of another block stays
    held and its EXPIRE joins it."""
    env = await started(dut, read_latency=20, write_latency=400)
    pool = pool_of(dut)
    victim = same_set(env, 2, 1)[0]
    others = same_set(env, 2, 6)[1:]
    kept = spare_blocks(env, 1, set([victim] + others))[0]
    for block in [victim, kept] + others:
        env.load_block(block, mixed_block(env, 500))
    env.wb_errors.add(victim)
    env.issue(OP_STOP, victim, offset=0, gen=GEN, owner=OWNER)
    await env.wait_until(lambda: is_resident(env, victim) and not env.inflight, 2000)
    assert await evict_by_set(env, victim, others), "victim never written back"
    await prefetch_all(env, pool, [(kept, env.now + 500), (victim, env.now + 500)])
    await env.wait_until(lambda: kept in held_now(env), 400)
    await env.wait_until(lambda: (ERR_WRITEBACK, victim) in env.errors_seen, 2000)
    await cycles(env, 40)
    assert len(reads_of(env, victim)) == 1, "the prefetch of a fenced block read it"
    assert not is_resident(env, victim), "the prefetch of a fenced block was installed"
    assert victim not in [block for block, _ in mshr_states(env).values()]
    assert held_now(env) == [kept]
    expire = env.issue(OP_EXPIRE, kept, deadline=env.now + 500)
    await env.drain()
    assert results_of(env, expire) == [RES_PARKED, RES_DONE]
    assert len(reads_of(env, kept)) == 1


@watchdog.test(WATCHDOG_CYCLES)
async def test_expire_room_keeps_line(dut):
    """An EXPIRE that hits but waits for event room keeps its line while the
    fills of older command misses in its set take ways, so it still hits
    when room returns."""
    env = await started(dut, read_latency=40)
    blocks = same_set(env, 1, 8)
    target, old, fresh = blocks[0], blocks[1:4], blocks[4:8]
    for block in blocks:
        env.load_block(block, mixed_block(env, 0))
    for block in [target] + old:
        stale_stop(env, block)
        await env.drain()
    env.hold_reads = True
    misses = [stale_stop(env, block) for block in fresh]
    await env.wait_until(lambda: all(results_of(env, op) for op in misses), 400)
    env.room = 0
    env.offer_expire_anyway = True
    expire = env.issue(OP_EXPIRE, target, deadline=env.now)
    await cycles(env, 20)
    assert not results_of(env, expire), "an EXPIRE was taken without event room"
    env.hold_reads = False
    await cycles(env, 300)
    assert is_resident(env, target), "the line of an EXPIRE waiting for room was evicted"
    env.room = 1
    await env.drain()
    assert results_of(env, expire) == [RES_DONE], results_of(env, expire)
    assert len(reads_of(env, target)) == 1



# ----------------------------------------------------------------------------
# Read order
# ----------------------------------------------------------------------------

# A miss register can be read from the cycle after its miss leaves s0, which
# is 3 cycles before the miss's result
READY_LAG = 3


class FillTracker:
    """Follows the fills of a run from results and reads, for ReadOrder."""

    def __init__(self, env):
        self.env = env
        self.order = ReadOrder()
        self.open = {}
        self.results_seen = 0
        self.log_seen = 0
        self.joins = 0
        self.unknown = []

    def update(self):
        """Takes new results and log entries in cycle order. A read can be
        accepted before the result of the miss that opened it, so a read of
        no open fill waits for that result."""
        env = self.env
        items = [(cycle, 1, op, code) for op, code, _, cycle in env.results[self.results_seen:]]
        items += [(cycle, 0 if kind == "install" else 2, kind, block)
                  for kind, cycle, block in env.log[self.log_seen:] if kind in ("install", "ar")]
        self.results_seen = len(env.results)
        self.log_seen = len(env.log)
        for cycle, rank, first, second in sorted(items, key=lambda item: item[:2]):
            if rank == 0:
                self.open.pop(second, None)
            elif rank == 2 and self.order.read(second, cycle) is None:
                self.unknown.append((second, cycle))
            elif rank == 1 and second == RES_PARKED and not first["replay"]:
                self.parked(first, cycle)

    def parked(self, op, cycle):
        fill = self.open.get(op["block"])
        if fill is None:
            fill = self.order.open(op["block"], cycle - READY_LAG, op["kind"] == OP_EXPIRE)
            self.open[op["block"]] = fill
            early = [item for item in self.unknown if item[0] == op["block"]]
            if early:
                self.unknown.remove(early[0])
                self.order.read(op["block"], early[0][1])
        elif op["kind"] == OP_EXPIRE:
            if fill["read"] is None and fill["expire"] is None:
                self.joins += 1
            self.order.join(fill, cycle - READY_LAG)

    def expire_open(self):
        return sum(1 for fill in self.open.values() if fill["expire"] == fill["ready"])


@watchdog.test(WATCHDOG_CYCLES)
async def test_read_order_few_reads(dut):
    """Memory holds arready low while N reads are out (N = 2, 4). Commands
    keep opening miss registers, EXPIREs take the held ones, and some EXPIREs
    join command fills that still wait to be read. Every read must follow
    the rule (EXPIRE fills first, then the fill opened first), and each
    fill waits for at most the reads the rule puts ahead of it and the one
    already in the request register."""
    env = await started(dut, read_latency=40)
    env.expire_first = True
    expire_blocks = list(range(1, 9))
    command_blocks = [block for block in range(12, env.geo.blocks) if block not in expire_blocks]
    for limit in (2, 4):
        tracker = FillTracker(env)
        env.read_limit = limit
        deadline = env.now + 50
        for block in expire_blocks:
            env.load_block(block, [armed(deadline, tag=offset) for offset in range(env.geo.d)])
        next_command = 0
        next_expire = 0
        commands = 0
        most_out = 0
        for cycle in range(2400):
            await RisingEdge(dut.clk)
            await ReadOnly()
            tracker.update()
            most_out = max(most_out, len(env.reads_out))
            if cycle >= 2000:
                continue
            busy = set(tracker.open) | {op["block"] for op in env.pending} \
                | {op["block"] for op in env.inflight} | set(env.resident.values())
            if env.current is not None:
                busy.add(env.current["block"])
            waiting = [op for op in env.pending if op["kind"] == OP_STOP and not op["replay"]]
            if len(waiting) < 2:
                for _ in range(len(command_blocks)):
                    block = command_blocks[next_command % len(command_blocks)]
                    next_command += 1
                    if block not in busy:
                        stale_stop(env, block)
                        commands += 1
                        break
            expires = [op for op in env.pending + list(env.inflight) if op["kind"] == OP_EXPIRE]
            if cycle % 150 == 75 and next_expire < len(expire_blocks) and not expires \
                    and tracker.expire_open() < 2:
                env.issue(OP_EXPIRE, expire_blocks[next_expire], deadline=deadline)
                next_expire += 1
            elif cycle % 150 == 0 and not expires:
                # an EXPIRE that joins a command fill still waiting for its read
                unread = [fill for fill in tracker.open.values()
                          if fill["read"] is None and fill["expire"] is None]
                if unread:
                    env.issue(OP_EXPIRE, unread[-1]["block"], deadline=deadline, free_order=True)
        await env.drain(40000)
        tracker.update()
        order = tracker.order
        assert not tracker.unknown, f"reads of no open fill: {tracker.unknown}"
        assert all(fill["read"] is not None for fill in order.fills), "a fill was never read"
        waits = order.waits()
        worst = max(waits, key=lambda item: item[1])
        dut._log.info(f"{limit} reads out: {len(order.fills)} fills, {commands} commands, "
                      f"{tracker.joins} joins, most reads waited {worst[1]} (bound {worst[2]}), "
                      f"longest wait {max(item[3] for item in waits)} cycles")
        faults = order.faults()
        assert not faults, f"reads out of order (read, passed over, cycle): {faults[:8]}"
        over = [item for item in waits if item[1] > item[2]]
        assert not over, f"fills that waited past their bound (block, reads, bound, cycles): {over[:8]}"
        assert most_out == limit, f"{most_out} reads out, the memory allows {limit}"
        assert next_expire == len(expire_blocks) and tracker.joins > 0
        assert env.events_seen == len(expire_blocks) * env.geo.d
        passed = [fill for fill in order.fills if fill["expire"] is not None
                  and any(other["order"] < fill["order"] and other["expire"] is None
                          and other["read"] > fill["read"] for other in order.fills)]
        assert passed, "no EXPIRE fill was read ahead of an older command fill"
        await env.reset()


# An operation leaves s0 4 cycles before its result, and the last beat of a
# read is taken by the miss registers a cycle after it is driven
RESULT_LAG = 4


@watchdog.test(WATCHDOG_CYCLES)
async def test_given_up_prefetch_join(dut):
    """A prefetch is given up while its read is out, and the group's EXPIRE
    of its block reaches s0 from a few cycles before the last beat is taken
    to a few cycles after. An EXPIRE that joins the fill no later than two
    cycles after its last beat, before its drop can be staged, keeps the
    fill: the block is read once and the EXPIRE runs on its replay."""
    env = await started(dut, read_latency=30)
    env.expire_first = True
    lag = None
    seen = {}
    rounds = [(None, 0)] + [(delta, pad) for pad in (0, 1) for delta in range(-12, 4)]
    for delta, pad in rounds:
        if {-1, 0, 1, 2} <= set(seen):
            break
        pool = pool_of(dut)
        blocks = spare_blocks(env, 18, set())
        chosen, listed, commands, late = blocks[0], blocks[1:8], blocks[8:16], blocks[16]
        deadline = env.now + 800
        env.load_block(chosen, [armed(deadline, tag=offset) for offset in range(env.geo.d)])
        for block in listed + commands + [late]:
            env.load_block(block, mixed_block(env, 300))
        env.hold_reads = True
        env.read_credit = 0
        await prefetch_all(env, pool, [(chosen, deadline)]
                           + [(block, env.now + 100 * (n + 1)) for n, block in enumerate(listed)])
        await park_commands(env, pool, commands)
        await env.wait_until(lambda: len(block_reads(env)) == 16, 400)
        command = stale_stop(env, late)
        await env.wait_until(lambda: results_of(env, command), 400)
        assert results_of(env, command)[0] == pool.miss(OP_STOP, late, env.now) == RES_RETRY
        assert pool.marked == [chosen], pool.marked
        await cycles(env, 20)

        # The chosen prefetch's read is the first out, and its data is let
        # through. The first round measures how soon it returns, and the
        # others issue the EXPIRE from 12 cycles ahead of that to 3 cycles
        # after, before the data is released when need be, and a cycle
        # later in the second sweep, because s0 takes operations every
        # other cycle.
        if pad:
            await cycles(env, pad)
        if delta is None:
            released = env.cycle
            env.read_credit = 1
            await env.wait_until(lambda: [b for k, _, b in env.log if k == "r"], 400)
        elif lag + delta < 0:
            await cycles(env, -(lag + delta))
        elif lag + delta > 0:
            released = env.cycle
            env.read_credit = 1
            await cycles(env, lag + delta)
        decide(env, pool, deadline)
        expire = env.issue(OP_EXPIRE, chosen, deadline=deadline)
        if delta is not None and lag + delta <= 0:
            released = env.cycle
            env.read_credit = 1
        await env.wait_until(lambda: results_of(env, expire), 400)

        def last_beats():
            return [cycle for kind, cycle, block in env.log if kind == "r" and block == chosen]

        await env.wait_until(last_beats, 400)
        last = last_beats()[0]
        if delta is None:
            lag = last - released
        relation = result_cycles(env, expire)[0] - RESULT_LAG - (last + 1)
        assert pool.filled(chosen) == "dropped"
        joined = relation <= 2
        if joined:
            assert results_of(env, expire)[0] == pool.miss(OP_EXPIRE, chosen, env.now) == RES_PARKED

        env.hold_reads = False
        await env.drain()
        decide(env, pool, None)
        reads = len(reads_of(env, chosen))
        dut._log.info(f"lag {lag}, EXPIRE in s0 {relation} cycles after the last beat: "
                      f"results {results_of(env, expire)}, {reads} reads")
        seen[relation] = reads
        assert results_of(env, expire)[-1] == RES_DONE, results_of(env, expire)
        assert env.events_seen == env.geo.d, f"{env.events_seen} events"
        if joined:
            assert not pool.drop(chosen), "the model dropped a joined fill"
            assert reads == 1, f"a joined EXPIRE read its block again ({relation} cycles after)"
        await env.reset()
    assert {-1, 0, 2} <= set(seen), f"relations met: {sorted(seen)}"
