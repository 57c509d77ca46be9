# ============================================================================
# ingress_tb.py
# Cycle-based driver and scoreboard around utm_ingress
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from ingress_model import (COUNT_BITS, OPC_START, OPC_STOP, ST_OK, ST_STALE, Geometry, IngressModel,
                           expected_response, pack_completion, pack_global_cfg,
                           pack_owner_cfg, pack_release, response_fields, unpack_win_cmd)


class Record:
    """One accepted command as the scoreboard follows it."""

    def __init__(self, port, command, status, deadline):
        self.port = port
        self.command = command
        self.status = status
        self.deadline = deadline
        self.response = None
        if status != ST_OK:
            self.response = expected_response(command, status)


class IngressTb:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.geometry = Geometry()
        self.model = IngressModel(self.geometry)
        self.random = random.Random(seed)
        ports = self.geometry.ports
        self.ports = ports

        # stimulus
        self.send = [deque() for _ in range(ports)]
        self.tvalid = [0] * ports
        self.tdata = [0] * ports
        self.current = [None] * ports
        self.rsp_ready_rate = [1.0] * ports
        self.cmd_ready_rate = 1.0
        self.window_limit = None
        self.gate_ready_rate = 1.0
        self.cpl_rate = 1.0
        self.cpl_delay = 0
        self.cpl_oldest = False
        self.cpl_port_delay = {}
        self.cpl_policy = self.default_policy
        self.live = [0] * self.geometry.owners
        self.now = 0
        self.now_step = lambda: 1
        self.enable = 1
        self.init_done = 1
        self.weights = [1] * ports
        self.release_queue = deque()
        self.sweep_release_queue = deque()

        # driven in the current cycle
        self.cmd_ready = 0
        self.gate_ready = 0
        self.gate_id = 0
        self.rsp_ready = [0] * ports
        self.cpl_valid = 0
        self.cpl_record = None
        self.release = None

        # scoreboard
        self.expected = [deque() for _ in range(ports)]
        self.to_window = [deque() for _ in range(ports)]
        self.window = []
        self.gates = deque()
        self.accepted = [0] * ports
        self.window_grants = [0] * ports
        self.window_order = []
        self.response_cycles = [[] for _ in range(ports)]
        self.accept_cycles = [[] for _ in range(ports)]
        self.held_cycles = [set() for _ in range(ports)]
        self.responses = [0] * ports
        self.errors = []
        self.cycle = 0
        self.handle_counter = 0x00100001
        self.in_reset = False
        self.scoreboard = True
        self.seen_statuses = set()
        self.status_tally = {}
        self.scheduled = deque()
        self.forced_cpl = None
        self.gating = (0, 0)

        # commands between acceptance and response, and counter reports
        self.flight_owners = [deque() for _ in range(ports)]
        self.flight = [0] * (self.geometry.owners + 1)
        self.quiet = [0] * (self.geometry.owners + 1)
        self.idle_low_seen = False
        self.busy_seen = set()
        self.stats_expected = []
        self.stats_seen = []

    # ------------------------------------------------------------------------
    # Set-up
    # ------------------------------------------------------------------------

    def default_policy(self, record):
        """OK for every command, except a STOP of an owner with no live timer."""
        command = record.command
        if command.opcode == OPC_STOP and self.live[command.owner] == 0:
            return ST_STALE, 0
        return ST_OK, self.new_handle()

    def new_handle(self):
        self.handle_counter = (self.handle_counter + 0x00100007) & 0xFFFFFFFF
        slot_mask = (1 << self.geometry.slot_bits) - 1
        return (self.handle_counter & 0xFFF00000) | (self.handle_counter & slot_mask)

    def apply_config(self):
        self.dut.owner_cfg.value = pack_owner_cfg(self.model.owners)
        self.dut.cfg.value = pack_global_cfg(self.geometry, self.enable, self.weights)
        self.dut.init_done.value = self.init_done

    def set_owner(self, owner, enable=True, port_mask=0xFF, quota=(1 << COUNT_BITS) - 1):
        self.model.owners[owner].enable = enable
        self.model.owners[owner].port_mask = port_mask
        self.model.owners[owner].quota = quota
        self.apply_config()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.now.value = 0
        dut.s_cmd_tvalid.value = 0
        dut.s_cmd_tdata.value = 0
        dut.m_rsp_tready.value = 0
        dut.order_ingress_cmd_ready.value = 0
        dut.order_ingress_cpl_valid.value = 0
        dut.order_ingress_cpl.value = 0
        dut.root_ingress_gate_ready.value = 0
        dut.root_ingress_gate_id.value = 0
        dut.evq_ingress_release_valid.value = 0
        dut.evq_ingress_release.value = 0
        dut.sweep_ingress_release_valid.value = 0
        dut.sweep_ingress_release.value = 0
        self.apply_config()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    # ------------------------------------------------------------------------
    # Per-cycle monitor and driver
    # ------------------------------------------------------------------------

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not self.in_reset:
                self.sample()
            else:
                self.quiet = [0] * (self.geometry.owners + 1)
            self.drive()

    def sample(self):
        dut = self.dut
        tready = int(dut.s_cmd_tready.value)
        rsp_valid = int(dut.m_rsp_tvalid.value)
        rsp_data = int(dut.m_rsp_tdata.value)
        cmd_valid = int(dut.ingress_order_cmd_valid.value)
        gate_valid = int(dut.ingress_root_gate_valid.value)

        # the levels of the cycle just ended show the handshakes before it
        self.check_flight()

        if tready and not all(self.gating):
            self.error(f"ready {tready:#x} with init_done, enable {self.gating}")

        # command handshakes, with the time base of the same cycle
        for port in range(self.ports):
            if self.tvalid[port] and (tready >> port) & 1:
                command = self.current[port]
                status = self.model.accept(command, port) if self.scoreboard else ST_OK
                deadline = (self.now + command.duration) & 0xFFFFFFFF
                record = Record(port, command, status, deadline)
                self.expected[port].append(record)
                if status == ST_OK:
                    self.to_window[port].append(record)
                self.accepted[port] += 1
                self.accept_cycles[port].append(self.cycle)
                self.tvalid[port] = 0
                self.flight_owners[port].append(command.owner)
                self.flight[-1] += 1
                if command.owner < self.geometry.owners:
                    self.flight[command.owner] += 1

        # gate entries, with the time base of the cycle that takes them
        if gate_valid and self.gate_ready:
            self.gates.append((self.gate_id, int(dut.ingress_root_gate_deadline.value), self.now))

        # window commands
        if cmd_valid and self.cmd_ready:
            fields = unpack_win_cmd(self.geometry, int(dut.ingress_order_cmd.value))
            self.check_window(fields)

        # responses
        for port in range(self.ports):
            if (rsp_valid >> port) & 1 and self.rsp_ready[port]:
                beat = (rsp_data >> (64 * port)) & ((1 << 64) - 1)
                self.check_response(port, response_fields(beat))
                self.response_cycles[port].append(self.cycle)
                owner = self.flight_owners[port].popleft()
                self.flight[-1] -= 1
                if owner < self.geometry.owners:
                    self.flight[owner] -= 1
            elif (rsp_valid >> port) & 1:
                self.held_cycles[port].add(self.cycle)

        # counter reports
        if int(dut.ingress_csr_stat_valid.value):
            value = int(dut.ingress_csr_stat.value)
            self.stats_seen.append((value >> 2, (value >> 1) & 1, value & 1))

    def check_flight(self):
        '''Idle and per-owner busy are low while a command is between its
        acceptance and its response, and rise within three cycles after the
        last response.'''
        dut = self.dut
        owners = self.geometry.owners
        levels = [int(dut.ingress_sweep_busy.value) >> o & 1 for o in range(owners)]
        levels.append(int(not int(dut.ingress_csr_idle.value)))
        for index, busy in enumerate(levels):
            name = "idle" if index == owners else f"busy[{index}]"
            if self.flight[index]:
                self.quiet[index] = 0
                if not busy:
                    self.error(f"{name} shows no command with {self.flight[index]} in flight")
            else:
                self.quiet[index] += 1
                if self.quiet[index] > 3 and busy:
                    self.error(f"{name} shows a command {self.quiet[index]} cycles after the last")
            if busy and self.flight[index]:
                if index == owners:
                    self.idle_low_seen = True
                else:
                    self.busy_seen.add(index)

    def check_window(self, fields):
        port = fields["port"]
        self.window_order.append(port)
        if not self.scoreboard:
            self.window_grants[port] += 1
            if fields["opcode"] == OPC_START:
                self.gates.popleft()
            record = self.to_window[port].popleft()
            record.rob = fields["rob"]
            record.ready_cycle = self.cycle + self.cpl_port_delay.get(port, self.cpl_delay)
            self.window.append(record)
            return
        if port >= self.ports or not self.to_window[port]:
            self.error(f"unexpected window command {fields}")
            return
        record = self.to_window[port].popleft()
        command = record.command
        self.window_grants[port] += 1
        expected = {"opcode": command.opcode, "owner": command.owner,
                    "handle": 0 if command.opcode == OPC_START else command.handle,
                    "tag": command.tag if command.opcode == OPC_START else 0}
        for name, value in expected.items():
            if fields[name] != value:
                self.error(f"window {name} {fields[name]:#x}, expected {value:#x}")
        if command.is_insert:
            if not self.gates:
                self.error("insert sent to the window without a gate entry")
            else:
                # the deadline is fixed in the cycle that takes the gate entry
                gate_id, gate_deadline, gate_now = self.gates.popleft()
                record.deadline = (gate_now + command.duration) & 0xFFFFFFFF
                if gate_id != fields["gate_id"] or gate_deadline != record.deadline \
                        or fields["deadline"] != record.deadline:
                    self.error(f"gate {gate_id}/{gate_deadline:#x} and window "
                               f"{fields['gate_id']}/{fields['deadline']:#x}, expected deadline "
                               f"{record.deadline:#x} from now {gate_now:#x}")
        record.rob = fields["rob"]
        record.ready_cycle = self.cycle + self.cpl_port_delay.get(port, self.cpl_delay)
        self.window.append(record)

    def check_response(self, port, fields):
        self.responses[port] += 1
        self.seen_statuses.add(fields["status"])
        self.status_tally[fields["status"]] = self.status_tally.get(fields["status"], 0) + 1
        if not self.scoreboard:
            self.expected[port].popleft()
            return
        if not self.expected[port]:
            self.error(f"port {port}: response with no command {fields}")
            return
        record = self.expected[port].popleft()
        if record.response is None:
            self.error(f"port {port}: response {fields} before the window completed")
        elif fields != record.response:
            self.error(f"port {port}: response {fields}, expected {record.response}")

    def drive(self):
        dut = self.dut
        rnd = self.random
        if self.scheduled:
            self.scheduled.popleft()(self)
        self.gating = (self.init_done, self.enable)

        # time base
        self.now = (self.now + self.now_step()) & 0xFFFFFFFF
        dut.now.value = self.now

        # command ports
        for port in range(self.ports):
            if not self.tvalid[port] and self.send[port]:
                self.current[port] = self.send[port].popleft()
                self.tvalid[port] = 1
                self.tdata[port] = self.current[port].beat()
        dut.s_cmd_tvalid.value = sum(v << p for p, v in enumerate(self.tvalid))
        dut.s_cmd_tdata.value = sum(d << (128 * p) for p, d in enumerate(self.tdata))

        # response ready
        self.rsp_ready = [int(rnd.random() < rate) for rate in self.rsp_ready_rate]
        dut.m_rsp_tready.value = sum(v << p for p, v in enumerate(self.rsp_ready))

        # window and gate
        self.cmd_ready = int(rnd.random() < self.cmd_ready_rate)
        if self.window_limit is not None and len(self.window) >= self.window_limit:
            self.cmd_ready = 0
        dut.order_ingress_cmd_ready.value = self.cmd_ready
        self.gate_ready = int(rnd.random() < self.gate_ready_rate)
        if self.gate_ready:
            self.gate_id = rnd.randrange(64)
        dut.root_ingress_gate_ready.value = self.gate_ready
        dut.root_ingress_gate_id.value = self.gate_id

        # one completion, any command in the window
        self.cpl_valid = 0
        ready = [r for r in self.window if r.ready_cycle <= self.cycle]
        record = None
        if self.forced_cpl is not None:
            record, status, handle = self.forced_cpl
            self.forced_cpl = None
        elif ready and rnd.random() < self.cpl_rate:
            if self.cpl_oldest:
                record = min(ready, key=lambda item: item.ready_cycle)
            else:
                record = rnd.choice(ready)
            status, handle = self.cpl_policy(record)
        if record is not None:
            self.window.remove(record)
            record.response = expected_response(record.command, status, handle)
            self.model.complete(record.command, status)
            if status == ST_OK and record.command.opcode == OPC_START:
                self.live[record.command.owner] += 1
            if status == ST_OK and record.command.opcode == OPC_STOP:
                self.live[record.command.owner] -= 1
            if status == ST_OK and record.command.opcode in (OPC_START, OPC_STOP):
                self.stats_expected.append((record.command.owner,
                                            int(record.command.opcode == OPC_START),
                                            int(record.command.opcode == OPC_STOP)))
            dut.order_ingress_cpl.value = pack_completion(self.geometry, record.port,
                                                          record.rob, status, handle)
            self.cpl_valid = 1
        dut.order_ingress_cpl_valid.value = self.cpl_valid

        # quota release from the event queue
        if self.release_queue:
            owner, amount = self.release_queue.popleft()
            if owner is not None:
                self.model.release(owner, amount)
                dut.evq_ingress_release.value = pack_release(owner, amount)
                dut.evq_ingress_release_valid.value = 1
            else:
                dut.evq_ingress_release_valid.value = 0
        else:
            dut.evq_ingress_release_valid.value = 0

        # quota release from the sweep, which may meet one from the event queue
        dut.sweep_ingress_release_valid.value = 0
        if self.sweep_release_queue:
            owner, amount = self.sweep_release_queue.popleft()
            if owner is not None:
                self.model.release(owner, amount)
                dut.sweep_ingress_release.value = pack_release(owner, amount)
                dut.sweep_ingress_release_valid.value = 1

    # ------------------------------------------------------------------------
    # Helpers for tests
    # ------------------------------------------------------------------------

    def pending(self):
        return any(self.send) or any(self.tvalid) or any(self.expected) or self.window

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not self.pending():
                break
            await RisingEdge(self.dut.clk)
        for _ in range(8):
            await RisingEdge(self.dut.clk)
        if self.gates:
            self.error(f"gate entries taken with no window command: {list(self.gates)}")
        if self.pending():
            self.error("traffic did not drain: "
                       f"send {[len(q) for q in self.send]} "
                       f"expected {[len(q) for q in self.expected]} window {len(self.window)}")

    def at_next_cycles(self, *actions):
        self.scheduled.extend(actions)

    async def settle(self):
        while self.scheduled:
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)

    def counts(self):
        value = int(self.dut.ingress_csr_count.value)
        mask = (1 << COUNT_BITS) - 1
        return [(value >> (COUNT_BITS * o)) & mask for o in range(self.geometry.owners)]

    def check_counts(self):
        counts = self.counts()
        if counts != self.model.count:
            self.error(f"quota counts {counts}, expected {self.model.count}")

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])
        assert self.stats_seen == self.stats_expected, \
            f"counter reports {self.stats_seen[:8]}, expected {self.stats_expected[:8]}"

    # ------------------------------------------------------------------------
    # Reset in mid-traffic
    # ------------------------------------------------------------------------

    def assert_reset(self):
        """Drop every transfer in flight, as the unit does."""
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.send = [deque() for _ in range(self.ports)]
        self.tvalid = [0] * self.ports
        self.tdata = [0] * self.ports
        self.expected = [deque() for _ in range(self.ports)]
        self.to_window = [deque() for _ in range(self.ports)]
        self.window = []
        self.gates = deque()
        self.release_queue = deque()
        self.sweep_release_queue = deque()
        self.flight_owners = [deque() for _ in range(self.ports)]
        self.flight = [0] * (self.geometry.owners + 1)
        self.stats_expected = []
        self.stats_seen = []
        self.model.count = [0] * self.geometry.owners
        self.live = [0] * self.geometry.owners
        self.current = [None] * self.ports

    def check_idle_in_reset(self):
        dut = self.dut
        outputs = {"s_cmd_tready": dut.s_cmd_tready, "m_rsp_tvalid": dut.m_rsp_tvalid,
                   "ingress_order_cmd_valid": dut.ingress_order_cmd_valid,
                   "ingress_root_gate_valid": dut.ingress_root_gate_valid,
                   "ingress_csr_count": dut.ingress_csr_count,
                   "ingress_csr_stat_valid": dut.ingress_csr_stat_valid,
                   "ingress_sweep_busy": dut.ingress_sweep_busy}
        for name, handle in outputs.items():
            if not handle.value.is_resolvable or int(handle.value) != 0:
                self.error(f"{name} is {handle.value} in reset")

    def release_reset(self):
        self.dut.rst_n.value = 1
        self.in_reset = False
