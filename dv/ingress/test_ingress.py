# ============================================================================
# test_ingress.py
# Directed tests of the command ingress
# ============================================================================

import bisect

import cocotb
from cocotb.triggers import RisingEdge

from ingress_model import (OPC_RESTART, OPC_START, OPC_STOP, ST_BAD_HANDLE, ST_BAD_OPCODE,
                           ST_BAD_OWNER, ST_FENCED, ST_FULL, ST_HORIZON, ST_NOT_OWNER, ST_OK,
                           ST_QUOTA, ST_STALE, Command, WrrModel)
from ingress_tb import IngressTb
import watchdog

WATCHDOG_CYCLES = 200_000


async def cycles(tb, count):
    for _ in range(count):
        await RisingEdge(tb.dut.clk)


def handle_of(tb, generation, slot):
    return (generation << 20) | (slot & ((1 << tb.geometry.slot_bits) - 1))


def open_owners(tb):
    for owner in range(tb.geometry.owners):
        tb.set_owner(owner, quota=1 << 20)


# ----------------------------------------------------------------------------
# Statuses
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_statuses(dut):
    """Every ingress status and the order of the checks."""
    tb = IngressTb(dut, seed=11)
    await tb.start()
    geometry = tb.geometry
    tb.set_owner(0, quota=3, port_mask=0xFD if geometry.ports > 1 else 0xFF)
    disabled = geometry.owners - 1 if geometry.owners > 1 else geometry.owners
    handle = handle_of(tb, 5, 9)

    plan = [
        Command(0x00, 0, cookie=1),
        Command(0x04, 0, cookie=2),
        Command(0xFF, 200, cookie=3, duration=1 << 31),
        Command(OPC_STOP, geometry.owners, cookie=4, handle=handle),
        Command(OPC_START, 255, cookie=5, duration=1 << 31),
        Command(OPC_STOP, disabled, cookie=6, handle=handle),
        Command(OPC_RESTART, 0, cookie=7, handle=handle, duration=(1 << 31) - 1, tag=0x5A5),
        Command(OPC_RESTART, 0, cookie=8, handle=handle, duration=1 << 31),
        Command(OPC_START, 0, cookie=9, duration=0xFFFFFFFF, tag=1),
        Command(OPC_START, 0, cookie=10, duration=0, tag=0xABC, handle=0x12345678,
                reserved=0xFFFFF),
        Command(OPC_START, 0, cookie=11, duration=77, tag=2),
        Command(OPC_START, 0, cookie=12, duration=78, tag=3),
        Command(OPC_START, 0, cookie=13, duration=79, tag=4),
        Command(OPC_START, 0, cookie=14, duration=1 << 31, tag=4),
        Command(OPC_STOP, 0, cookie=15, handle=handle),
    ]
    if geometry.slot_bits < 20:
        bad_slot = 1 << geometry.slot_bits
        plan += [
            Command(OPC_STOP, 0, cookie=16, handle=handle | bad_slot),
            Command(OPC_RESTART, 0, cookie=17, handle=(1 << 19) | (3 << 20), duration=1 << 31),
            Command(OPC_STOP, disabled, cookie=18, handle=handle | bad_slot),
            Command(OPC_START, 0, cookie=19, handle=0xFFFFFFFF, duration=5),
        ]
    tb.send[0].extend(plan)
    if geometry.ports > 1:
        tb.send[1].append(Command(OPC_STOP, 0, cookie=20, handle=handle))
    tb.cpl_policy = lambda record: (ST_STALE if record.command.opcode == OPC_STOP else ST_OK,
                                    tb.new_handle())
    await tb.drain()
    tb.check_counts()
    tb.finish()

    wanted = {ST_BAD_OPCODE, ST_BAD_OWNER, ST_HORIZON, ST_QUOTA, ST_OK, ST_STALE}
    if geometry.slot_bits < 20:
        wanted.add(ST_BAD_HANDLE)
    assert wanted <= tb.seen_statuses, f"statuses seen {sorted(tb.seen_statuses)}"
    assert tb.responses[0] == len(plan)


@watchdog.test(WATCHDOG_CYCLES)
async def test_window_statuses(dut):
    """Completion statuses and handles, out of order, with the releases of STOP and FULL."""
    tb = IngressTb(dut, seed=12)
    await tb.start()
    tb.set_owner(0)
    statuses = [ST_OK, ST_STALE, ST_NOT_OWNER, ST_FENCED]
    tb.send[0].append(Command(OPC_START, 0, cookie=0x300, duration=5))
    tb.send[0].append(Command(OPC_START, 0, cookie=0x301, duration=6))
    for index, status in enumerate(statuses):
        tb.send[0].append(Command(OPC_STOP, 0, cookie=index, handle=handle_of(tb, index, index)))
        tb.send[0].append(Command(OPC_RESTART, 0, cookie=0x100 + index,
                                  handle=handle_of(tb, index, 2 * index), duration=index))
    for index in range(4):
        tb.send[0].append(Command(OPC_START, 0, cookie=0x200 + index, duration=index, tag=index))

    def policy(record):
        cookie = record.command.cookie
        if cookie >= 0x300:
            return ST_OK, tb.new_handle()
        if cookie >= 0x200:
            return (ST_FULL if cookie & 1 else ST_OK), tb.new_handle()
        return statuses[cookie & 0xFF], tb.new_handle()

    tb.cpl_policy = policy
    tb.cpl_delay = 6
    await tb.drain()
    tb.check_counts()
    tb.finish()
    assert tb.model.count[0] == 3
    assert {ST_OK, ST_STALE, ST_NOT_OWNER, ST_FENCED, ST_FULL} <= tb.seen_statuses


# ----------------------------------------------------------------------------
# Traffic on every port
# ----------------------------------------------------------------------------

def random_command(tb, rnd, port, cookie):
    geometry = tb.geometry
    owner = port % geometry.owners
    pick = rnd.random()
    if pick < 0.03:
        return Command(rnd.choice([0, 4, 0x80]), owner, cookie=cookie)
    if pick < 0.06:
        return Command(OPC_STOP, geometry.owners + rnd.randrange(4), cookie=cookie)
    if pick < 0.09:
        return Command(OPC_START, owner, cookie=cookie, duration=(1 << 31) + rnd.randrange(99))
    opcode = rnd.choice([OPC_START, OPC_STOP, OPC_RESTART])
    return Command(opcode, owner, cookie=cookie,
                   handle=handle_of(tb, rnd.randrange(4096), rnd.randrange(1 << 20)),
                   duration=rnd.randrange(1 << 31), tag=rnd.randrange(4096))


async def random_traffic(tb, per_port, seed_statuses=True):
    rnd = tb.random
    tb.rsp_ready_rate = [0.3 + 0.7 * rnd.random() for _ in range(tb.ports)]
    tb.cmd_ready_rate = 0.7
    tb.gate_ready_rate = 0.6
    tb.cpl_rate = 0.8
    tb.cpl_delay = 3
    tb.now_step = lambda: rnd.choice([0, 1, 1, 1000])
    if seed_statuses:
        def policy(record):
            opcode = record.command.opcode
            if opcode == OPC_START:
                return rnd.choice([ST_OK, ST_OK, ST_OK, ST_FULL]), tb.new_handle()
            status = rnd.choice([ST_OK, ST_STALE, ST_NOT_OWNER, ST_FENCED])
            if opcode == OPC_STOP and tb.live[record.command.owner] == 0:
                status = ST_STALE
            return status, tb.new_handle()
        tb.cpl_policy = policy
    for port in range(tb.ports):
        for index in range(per_port):
            tb.send[port].append(random_command(tb, rnd, port, index))


@watchdog.test(WATCHDOG_CYCLES)
async def test_all_ports(dut):
    """Random traffic on all ports, back-pressure everywhere, out-of-order completions."""
    tb = IngressTb(dut, seed=21)
    await tb.start()
    open_owners(tb)
    per_port = 400 // tb.ports + 20
    await random_traffic(tb, per_port)
    await tb.drain(limit=40000)
    tb.check_counts()
    tb.finish()
    assert sum(tb.responses) == per_port * tb.ports


@watchdog.test(WATCHDOG_CYCLES)
async def test_response_backpressure(dut):
    """A stalled response stream fills its reorder buffer and stops only its own port."""
    tb = IngressTb(dut, seed=22)
    await tb.start()
    open_owners(tb)
    for port in range(tb.ports):
        for index in range(60):
            tb.send[port].append(Command(OPC_STOP, port % tb.geometry.owners, cookie=index,
                                         handle=handle_of(tb, 2, index)))
    tb.rsp_ready_rate = [0.0] + [1.0] * (tb.ports - 1)
    await cycles(tb, 100 + 60 * tb.ports)
    # reorder buffer, response register and port queue
    assert tb.accepted[0] == 16 + 1 + 2, f"port 0 accepted {tb.accepted[0]} while stalled"
    assert all(tb.accepted[p] == 60 for p in range(1, tb.ports))
    assert int(dut.s_cmd_tready.value) & 1 == 0
    for port in range(tb.ports):
        tb.rsp_ready_rate = [0.5] * tb.ports
    await tb.drain()
    tb.finish()
    assert tb.responses == [60] * tb.ports


@watchdog.test(WATCHDOG_CYCLES)
async def test_wrr_weights(dut):
    """Grant shares follow the weights over a long saturated run at one command per cycle."""
    tb = IngressTb(dut, seed=31)
    await tb.start()
    open_owners(tb)
    table = [3, 1, 0, 15, 2, 8, 5, 1]
    tb.weights = table[:tb.ports]
    tb.apply_config()
    effective = [max(1, weight) for weight in tb.weights]
    for port in range(tb.ports):
        for index in range(3000):
            tb.send[port].append(Command(OPC_STOP, port % tb.geometry.owners, cookie=index,
                                         handle=handle_of(tb, 1, index)))
    await cycles(tb, 100)
    start = list(tb.window_grants)
    start_cycle = tb.cycle
    await cycles(tb, 1500)
    grants = [after - before for after, before in zip(tb.window_grants, start)]
    elapsed = tb.cycle - start_cycle
    for queue in tb.send:
        queue.clear()
    await tb.drain()
    tb.finish()
    assert sum(grants) >= elapsed - 2, f"{sum(grants)} commands in {elapsed} cycles"
    for port in range(tb.ports):
        share = grants[port] / sum(grants)
        want = effective[port] / sum(effective)
        assert abs(share - want) < 0.01, f"port {port} share {share:.3f}, weights {want:.3f}"


async def watch_full(tb, full):
    """Record every port whose reorder buffer is full while it has a command
    offered."""
    dut = tb.dut
    while True:
        await RisingEdge(dut.clk)
        offered = int(dut.rob_full.value) & int(dut.s_cmd_tvalid.value)
        for port in range(tb.ports):
            if (offered >> port) & 1:
                full.add(port)


RSP_QUIET_CYCLES = 64


def grant_cycles(tb, busy):
    """Cycle of each grant of the busy ports, one cycle ahead of the
    acceptance that refills the port's queue. A port's first two
    acceptances fill its queue, and its last two grants are followed by
    none, so they have no cycle."""
    cycles = {}
    for port in busy:
        cycles[port] = [cycle - 1 for cycle in tb.accept_cycles[port][2:]]
    return cycles


def passable(tb, port, cycle):
    """Whether the rule lets a grant in this cycle pass over the port: its
    response was held in the cycle before, or none of its responses was
    taken in the RSP_QUIET_CYCLES cycles before."""
    if cycle - 1 in tb.held_cycles[port]:
        return True
    taken = tb.response_cycles[port]
    first = bisect.bisect_left(taken, cycle - RSP_QUIET_CYCLES)
    return first == len(taken) or taken[first] >= cycle


async def grant_order_at_full_buffers(dut, tb, weights, busy, commands, window_limit,
                                      port_delay=None):
    """Saturate the busy ports while the window completes its earliest ready
    command in at most one cycle of two, so that reorder buffers fill while
    every response is taken, and compare the order in which commands reach
    the window with the rule's."""
    tb.weights = weights
    tb.apply_config()
    tb.window_limit = window_limit
    tb.cpl_rate = 0.5
    tb.cpl_delay = 8
    tb.cpl_port_delay = port_delay or {}
    tb.cpl_oldest = True
    for port in busy:
        for index in range(commands):
            tb.send[port].append(Command(OPC_STOP, port % tb.geometry.owners, cookie=index,
                                         handle=handle_of(tb, 1, index)))
    full = set()
    watcher = cocotb.start_soon(watch_full(tb, full))
    await tb.drain(limit=40 * commands * len(busy))
    watcher.cancel()
    tb.finish()
    order = tb.window_order
    assert len(order) == commands * len(busy), f"{len(order)} commands reached the window"
    assert full, "no reorder buffer filled, so the case did not reach its condition"

    # Every busy port has a command waiting until its last grants, which
    # are left unchecked with those of the other ports after them.
    cycles = grant_cycles(tb, busy)
    model = WrrModel(weights)
    granted = [0] * tb.ports
    passed_over = 0
    for index, port in enumerate(order):
        if granted[port] >= len(cycles[port]):
            break
        cycle = cycles[port][granted[port]]
        granted[port] += 1
        waiting = set(busy)
        stuck = {other for other in busy if passable(tb, other, cycle)}
        expected = model.expected(waiting)
        passed = model.take(port, waiting, stuck)
        if passed is None:
            around = order[max(0, index - 12):index + 4]
            assert False, (f"grant {index} in cycle {cycle} went to port {port}, the rule "
                           f"gives {expected}; ports around it {around}, ports that may be "
                           f"passed over {sorted(stuck)}, buffers full on ports {sorted(full)}")
        passed_over += len(passed)
    checked = sum(granted)
    dut._log.info("%d grants checked, %d passes over a held or quiet port, reorder buffers "
                  "full on ports %s", checked, passed_over, sorted(full))
    assert checked >= commands - 2, f"only {checked} grants checked"


@watchdog.test(WATCHDOG_CYCLES)
async def test_wrr_full_buffer(dut):
    """Weight 3 on port 0 and 1 elsewhere, every port saturated, with a
    reorder buffer full: runs of exactly the weight in index order."""
    tb = IngressTb(dut, seed=32)
    await tb.start()
    open_owners(tb)
    weights = [3] + [1] * (tb.ports - 1)
    await grant_order_at_full_buffers(dut, tb, weights, list(range(tb.ports)), 240, 64)


@watchdog.test(WATCHDOG_CYCLES)
async def test_wrr_full_buffer_gaps(dut):
    """Weight 1 everywhere with ports 2, 4, 5, 6 and 7 saturated, those
    within PORTS, or port 0 alone at one port. The commands of port 4 take
    longer in the window, so its reorder buffer fills first."""
    tb = IngressTb(dut, seed=33)
    await tb.start()
    open_owners(tb)
    busy = [port for port in (2, 4, 5, 6, 7) if port < tb.ports] or [0]
    slow = 4 if 4 in busy else busy[0]
    await grant_order_at_full_buffers(dut, tb, [1] * tb.ports, busy, 240, 64,
                                      port_delay={slow: 60})


# ----------------------------------------------------------------------------
# Quota
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_quota(dut):
    """Quota taken back to back and released by completions and the event queue at once."""
    tb = IngressTb(dut, seed=41)
    await tb.start()
    tb.set_owner(0, quota=4)
    for index in range(6):
        tb.send[0].append(Command(OPC_START, 0, cookie=index, duration=index))
    tb.cpl_rate = 0.0
    await cycles(tb, 40)
    assert tb.counts()[0] == 4, f"count {tb.counts()[0]} after six STARTs at quota 4"
    starts = sorted(tb.window, key=lambda record: record.command.cookie)
    assert len(starts) == 4

    def complete(record, status):
        def action(bench):
            bench.forced_cpl = (record, status, bench.new_handle())
        return action

    def release(amount):
        def action(bench):
            bench.release_queue.append((0, amount))
        return action

    def both(*actions):
        def action(bench):
            for item in actions:
                item(bench)
        return action

    # same cycle at the ports, then aligned at the count (completions take one
    # cycle more than event releases to reach it)
    tb.at_next_cycles(both(complete(starts[0], ST_FULL), release(1)),
                      complete(starts[1], ST_OK),
                      complete(starts[2], ST_FULL),
                      release(1),
                      complete(starts[3], ST_OK))
    await tb.settle()
    await cycles(tb, 6)
    assert tb.counts()[0] == 0, f"count {tb.counts()[0]} after releases"

    # takes and releases meet: STOPs complete while STARTs commit
    tb.send[0].extend([Command(OPC_START, 0, cookie=0x10 + i, duration=i) for i in range(2)])
    tb.send[0].extend([Command(OPC_STOP, 0, cookie=0x20 + i, handle=handle_of(tb, 1, i))
                       for i in range(2)])
    tb.send[0].extend([Command(OPC_START, 0, cookie=0x30 + i, duration=i) for i in range(2)])
    tb.cpl_rate = 1.0
    tb.cpl_delay = 0
    await tb.drain()
    tb.check_counts()
    tb.finish()
    assert tb.model.count[0] == 2


@watchdog.test(WATCHDOG_CYCLES)
async def test_quota_shared_owner(dut):
    """All ports start timers of one owner back to back, and exactly the quota passes."""
    tb = IngressTb(dut, seed=42)
    await tb.start()
    quota = 5
    tb.set_owner(0, quota=quota)
    tb.scoreboard = False
    for port in range(tb.ports):
        for index in range(3):
            tb.send[port].append(Command(OPC_START, 0, cookie=index, duration=index))
    tb.cpl_rate = 0.0
    await cycles(tb, 60)
    expected = min(quota, 3 * tb.ports)
    assert tb.counts()[0] == expected, f"count {tb.counts()[0]}"
    assert len(tb.window) == expected, f"{len(tb.window)} STARTs reached the window"
    tb.cpl_rate = 1.0
    await tb.drain()
    tb.finish()
    assert tb.status_tally.get(ST_QUOTA, 0) == 3 * tb.ports - expected


# ----------------------------------------------------------------------------
# Gate entries
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_gate(dut):
    """Inserts wait for a gate entry, and failed inserts take none."""
    tb = IngressTb(dut, seed=51)
    await tb.start()
    tb.set_owner(0, quota=2)
    tb.gate_ready_rate = 0.0
    tb.send[0].extend([
        Command(OPC_START, 0, cookie=1, duration=1 << 31),
        Command(OPC_STOP, 0, cookie=2, handle=handle_of(tb, 1, 1)),
        Command(OPC_RESTART, 0, cookie=3, handle=handle_of(tb, 1, 1), duration=40),
        Command(OPC_STOP, 0, cookie=4, handle=handle_of(tb, 1, 2)),
    ])
    await cycles(tb, 30)
    assert tb.window_grants[0] == 1, "only the STOP ahead of the RESTART may pass"
    assert int(dut.ingress_root_gate_valid.value) == 1
    assert tb.responses[0] == 2
    tb.gate_ready_rate = 0.3
    tb.send[0].extend([Command(OPC_START, 0, cookie=5 + i, duration=i) for i in range(4)])
    await tb.drain()
    tb.check_counts()
    tb.finish()
    assert tb.status_tally.get(ST_QUOTA) == 2


@cocotb.test()
async def test_gate_full_deadline(dut):
    """An insert that waits for a gate entry has its deadline fixed from now
    in the cycle that takes the entry, never from now at acceptance."""
    tb = IngressTb(dut, seed=53)
    await tb.start()
    open_owners(tb)
    tb.gate_ready_rate = 0.0
    accepted_now = tb.now
    tb.send[0].extend([
        Command(OPC_START, 0, cookie=1, duration=0),
        Command(OPC_RESTART, 0, cookie=2, handle=handle_of(tb, 3, 5), duration=2),
        Command(OPC_STOP, 0, cookie=3, handle=handle_of(tb, 3, 6)),
    ])
    await cycles(tb, 60)
    assert tb.window_grants[0] == 0, "an insert passed without a gate entry"
    assert int(dut.ingress_root_gate_valid.value) == 1
    waited = int(dut.ingress_root_gate_deadline.value) - accepted_now
    assert waited >= 50, f"offered deadline moved {waited} ticks, expected it to follow now"
    tb.gate_ready_rate = 1.0
    await cycles(tb, 20)
    assert tb.window_grants[0] == 3
    tb.gate_ready_rate = 0.5
    tb.send[0].extend([Command(OPC_START, 0, cookie=4 + i, duration=i) for i in range(8)])
    await tb.drain()
    tb.check_counts()
    tb.finish()


# ----------------------------------------------------------------------------
# Ready gating and reset
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_ready_gating(dut):
    """Ready stays low before init and while disabled, and buffered commands still finish."""
    tb = IngressTb(dut, seed=61)
    tb.init_done = 0
    tb.enable = 0
    await tb.start()
    open_owners(tb)
    for port in range(tb.ports):
        tb.send[port].extend(Command(OPC_STOP, 0, cookie=i, handle=handle_of(tb, 1, i))
                             for i in range(30))
    await cycles(tb, 20)
    assert sum(tb.accepted) == 0

    def set_flags(init_done, enable):
        def action(bench):
            bench.init_done = init_done
            bench.enable = enable
            bench.apply_config()
        return action

    tb.at_next_cycles(set_flags(1, 0))
    await tb.settle()
    await cycles(tb, 20)
    assert sum(tb.accepted) == 0
    tb.at_next_cycles(set_flags(1, 1))
    await tb.settle()
    await cycles(tb, 10)
    tb.at_next_cycles(set_flags(1, 0))
    await tb.settle()
    held = list(tb.accepted)
    await cycles(tb, 60)
    assert tb.accepted == held and sum(held) > 0
    assert tb.responses == held, "commands accepted before the enable dropped must finish"
    tb.at_next_cycles(set_flags(1, 1))
    await tb.drain()
    tb.finish()


@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic clears everything, and a command in the first cycle is served."""
    tb = IngressTb(dut, seed=71)
    await tb.start()
    open_owners(tb)
    await random_traffic(tb, 60)
    await cycles(tb, 150)
    assert sum(tb.accepted) > 0 and any(tb.counts())
    tb.at_next_cycles(lambda bench: bench.assert_reset())
    await tb.settle()
    for _ in range(4):
        await RisingEdge(dut.clk)
        tb.check_idle_in_reset()

    def restart(bench):
        bench.release_reset()
        bench.send[0].append(Command(OPC_START, 0, cookie=0xBEEF, duration=3, tag=7))
    tb.cpl_policy = tb.default_policy
    tb.at_next_cycles(restart)
    await tb.settle()
    await tb.drain()
    tb.check_counts()
    tb.finish()
    assert tb.status_tally.get(ST_OK, 0) >= 1


# ----------------------------------------------------------------------------
# Commands in flight, counter reports and sweep releases
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_flight_levels(dut):
    """Idle and per-owner busy follow every command from acceptance to its
    response, including one held by a stalled response stream."""
    tb = IngressTb(dut, seed=81)
    await tb.start()
    owners = tb.geometry.owners
    other = owners - 1
    tb.set_owner(0, quota=8)
    tb.set_owner(other, quota=8)
    await cycles(tb, 5)
    assert int(dut.ingress_csr_idle.value) == 1, "idle low with no command"

    # a STOP waits in the window, and its response is held at the port
    tb.cpl_rate = 0.0
    tb.rsp_ready_rate = [0.0] * tb.ports
    tb.send[0].append(Command(OPC_STOP, 0, cookie=1, handle=handle_of(tb, 1, 3)))
    await cycles(tb, 20)
    assert tb.window, "STOP did not reach the window"
    assert int(dut.ingress_csr_idle.value) == 0, "idle high with a command in the window"
    assert int(dut.ingress_sweep_busy.value) & 1, "owner 0 not busy"
    if other != 0:
        assert not (int(dut.ingress_sweep_busy.value) >> other) & 1, "idle owner shown busy"
    tb.cpl_rate = 1.0
    await cycles(tb, 20)
    assert not tb.window and tb.responses[0] == 0
    assert int(dut.ingress_csr_idle.value) == 0, "idle high with a response held at the port"

    # a rejected command of an owner beyond OWNERS counts in idle alone
    tb.send[tb.ports - 1].append(Command(OPC_START, 255, cookie=2, duration=5))
    tb.rsp_ready_rate = [1.0] * tb.ports
    await tb.drain()
    await cycles(tb, 4)
    assert int(dut.ingress_csr_idle.value) == 1, "idle low after every response left"
    assert int(dut.ingress_sweep_busy.value) == 0

    # random traffic with every check running each cycle
    open_owners(tb)
    tb.rsp_ready_rate = [0.6] * tb.ports
    tb.cpl_rate = 0.5
    await random_traffic(tb, 80)
    await tb.drain()
    await cycles(tb, 4)
    assert int(dut.ingress_csr_idle.value) == 1
    tb.finish()
    assert tb.idle_low_seen and 0 in tb.busy_seen


@watchdog.test(WATCHDOG_CYCLES)
async def test_counter_reports(dut):
    """One report for each START or STOP that completes OK, none for others."""
    tb = IngressTb(dut, seed=82)
    await tb.start()
    open_owners(tb)
    await random_traffic(tb, 150)
    await tb.drain()
    tb.finish()
    starts = sum(1 for _, start, _ in tb.stats_expected if start)
    stops = sum(1 for _, _, stop in tb.stats_expected if stop)
    assert starts and stops, f"{starts} STARTs and {stops} STOPs reported"


@watchdog.test(WATCHDOG_CYCLES)
async def test_sweep_release(dut):
    """Releases from the sweep meet those of the event queue and of
    completions in one cycle, for one owner and for two."""
    tb = IngressTb(dut, seed=83)
    await tb.start()
    owners = tb.geometry.owners
    second = 1 if owners > 1 else 0
    tb.set_owner(0, quota=40)
    tb.set_owner(second, quota=40)
    tb.cpl_rate = 0.0
    # every START commits, because the reorder buffer holds them all
    for index in range(7 if second else 14):
        tb.send[0].append(Command(OPC_START, 0, cookie=index, duration=index))
        if second:
            tb.send[0].append(Command(OPC_START, second, cookie=0x40 + index, duration=index))
    await cycles(tb, 100)
    starts = sorted(tb.window, key=lambda record: record.command.cookie)
    taken = [tb.counts()[0], tb.counts()[second]]
    assert taken[0] >= 7 and taken[1] >= 7, f"counts {taken}"

    def step(evq=None, sweep=None, record=None, status=ST_FULL):
        def action(bench):
            if evq:
                bench.release_queue.append(evq)
            if sweep:
                bench.sweep_release_queue.append(sweep)
            if record is not None:
                bench.forced_cpl = (record, status, bench.new_handle())
        return action

    own = [r for r in starts if r.command.owner == 0]
    tb.at_next_cycles(step(sweep=(0, 1)),
                      step(evq=(0, 1), sweep=(0, 1), record=own[0]),
                      step(evq=(0, 1), sweep=(second, 1), record=own[1]),
                      step(sweep=(second, 1)),
                      step(evq=(second, 1), sweep=(0, 1)))
    await tb.settle()
    await cycles(tb, 6)
    tb.check_counts()
    tb.cpl_rate = 1.0
    await tb.drain()
    tb.check_counts()
    tb.finish()


@watchdog.test(WATCHDOG_CYCLES)
async def test_sweep_release_with_completion(dut):
    """A sweep release for one owner beside an event queue release for
    another meets a completion release of the sweep's owner, with the
    completion one cycle ahead of the releases and in the same cycle. With
    one owner the two releases merge."""
    tb = IngressTb(dut, seed=84)
    await tb.start()
    other = 1 if tb.geometry.owners > 1 else 0
    tb.set_owner(0, quota=40)
    tb.set_owner(other, quota=40)
    tb.cpl_rate = 0.0
    for index in range(7):
        tb.send[0].append(Command(OPC_START, 0, cookie=index, duration=index))
        tb.send[0].append(Command(OPC_START, other, cookie=0x40 + index, duration=index))
    await cycles(tb, 100)
    starts = sorted(tb.window, key=lambda record: record.command.cookie)
    taken = [tb.counts()[0], tb.counts()[other]]
    assert taken[0] >= 7 and taken[1] >= 7, f"counts {taken}"
    second = [record for record in starts if record.command.cookie >= 0x40]

    def step(evq=None, sweep=None, record=None):
        def action(bench):
            if evq:
                bench.release_queue.append(evq)
            if sweep:
                bench.sweep_release_queue.append(sweep)
            if record is not None:
                bench.forced_cpl = (record, ST_FULL, bench.new_handle())
        return action

    tb.at_next_cycles(step(record=second[0]),
                      step(evq=(0, 1), sweep=(other, 1)),
                      step(evq=(0, 1), sweep=(other, 1), record=second[1]),
                      step(evq=(0, 1), sweep=(other, 1)))
    await tb.settle()
    await cycles(tb, 6)
    tb.check_counts()
    tb.cpl_rate = 1.0
    await tb.drain()
    tb.check_counts()
    tb.finish()
