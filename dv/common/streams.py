# ============================================================================
# streams.py
# Command sources and response sinks on packed port vectors
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge


class PortStreams:
    """Drives every command port and takes every response port.

    The ports of the block are packed vectors (one valid bit and one data
    field per port), so one driver serves all of them in a single clock
    loop. Each port has its own queue, valid chance and ready chance.
    """

    def __init__(self, dut, clock, reset_n, ports, seed=1,
                 cmd_prefix="s_cmd", rsp_prefix="m_rsp", cmd_bits=128, rsp_bits=64):
        self.clock = clock
        self.reset_n = reset_n
        self.ports = ports
        self.random = random.Random(seed)
        self.cmd_bits = cmd_bits
        self.rsp_bits = rsp_bits
        self.cmd_valid = getattr(dut, f"{cmd_prefix}_tvalid")
        self.cmd_ready = getattr(dut, f"{cmd_prefix}_tready")
        self.cmd_data = getattr(dut, f"{cmd_prefix}_tdata")
        self.rsp_valid = getattr(dut, f"{rsp_prefix}_tvalid")
        self.rsp_ready = getattr(dut, f"{rsp_prefix}_tready")
        self.rsp_data = getattr(dut, f"{rsp_prefix}_tdata")
        self.queues = [deque() for _ in range(ports)]
        self.valid_chance = [1.0] * ports
        self.ready_chance = [1.0] * ports
        self.on_accept = None
        self.on_response = None
        self.on_violation = None
        self.on_cycle = None
        self.cycle = 0
        self.accepted = 0
        self.answered = 0
        self._valid = 0
        self._data = 0
        self._ready = (1 << ports) - 1
        self._rsp_held = {}
        self.cmd_valid.value = 0
        self.cmd_data.value = 0
        self.rsp_ready.value = self._ready
        self.reset_cycles = 0
        cocotb.start_soon(self._run())

    def send(self, port, beat):
        self.queues[port].append(beat)

    def queued(self, port=None):
        if port is None:
            return sum(len(queue) for queue in self.queues)
        return len(self.queues[port])

    def flush(self):
        for queue in self.queues:
            queue.clear()
        self._valid = 0
        self.cmd_valid.value = 0

    def violation(self, message):
        if self.on_violation:
            self.on_violation(message)
        else:
            raise AssertionError(message)

    async def _run(self):
        edge = RisingEdge(self.clock)
        mask = (1 << self.cmd_bits) - 1
        while True:
            await edge
            self.cycle += 1
            if int(self.reset_n.value):
                self.reset_cycles = 0
            if not int(self.reset_n.value):
                # flops with an asynchronous reset that starts low settle at the first edge
                self.reset_cycles += 1
                if self.reset_cycles > 2 and (int(self.cmd_ready.value) or int(self.rsp_valid.value)):
                    self.violation("a stream handshake output is high in reset")
                self._rsp_held.clear()
                if self._valid:
                    self._valid = 0
                    self.cmd_valid.value = 0
                continue

            # commands taken at this edge
            ready = int(self.cmd_ready.value)
            taken = self._valid & ready
            for port in range(self.ports):
                if (taken >> port) & 1:
                    beat = self.queues[port].popleft()
                    self.accepted += 1
                    if self.on_accept:
                        self.on_accept(port, beat, self.cycle)

            # responses taken at this edge
            valid = int(self.rsp_valid.value)
            if valid:
                # only the ports that are valid must carry known data
                data = str(self.rsp_data.value)
                for port in range(self.ports):
                    if not (valid >> port) & 1:
                        if port in self._rsp_held:
                            self.violation(f"response port {port}: valid dropped before ready")
                            del self._rsp_held[port]
                        continue
                    top = len(data) - port * self.rsp_bits
                    bits = data[top - self.rsp_bits:top]
                    if not set(bits) <= {"0", "1"}:
                        self.violation(f"response port {port}: valid with unknown data {bits}")
                        continue
                    beat = int(bits, 2)
                    held = self._rsp_held.pop(port, None)
                    if held is not None and held != beat:
                        self.violation(f"response port {port}: data changed while waiting")
                    if (self._ready >> port) & 1:
                        self.answered += 1
                        if self.on_response:
                            self.on_response(port, beat, self.cycle)
                    else:
                        self._rsp_held[port] = beat
            elif self._rsp_held:
                self.violation(f"response ports {sorted(self._rsp_held)}: valid dropped before ready")
                self._rsp_held.clear()

            # handshake signals of the cycle, for monitors
            if self.on_cycle:
                self.on_cycle(self.cycle, self._valid, ready, valid, self._ready)

            # next beats
            new_valid = 0
            new_data = self._data
            for port in range(self.ports):
                queue = self.queues[port]
                still = (self._valid >> port) & 1 and not (taken >> port) & 1
                if still:
                    new_valid |= 1 << port
                    continue
                if queue and (self.valid_chance[port] >= 1.0
                              or self.random.random() < self.valid_chance[port]):
                    new_valid |= 1 << port
                    shift = port * self.cmd_bits
                    new_data = (new_data & ~(mask << shift)) | (queue[0] << shift)
            if new_valid != self._valid:
                self.cmd_valid.value = new_valid
                self._valid = new_valid
            if new_data != self._data:
                self.cmd_data.value = new_data
                self._data = new_data

            new_ready = 0
            for port in range(self.ports):
                chance = self.ready_chance[port]
                if chance >= 1.0 or self.random.random() < chance:
                    new_ready |= 1 << port
            if new_ready != self._ready:
                self.rsp_ready.value = new_ready
                self._ready = new_ready
