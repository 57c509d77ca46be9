# ============================================================================
# group_probe.py
# EXPIREs, prefetches and block reads seen between units
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from stimulus import ReadLog

OP_EXPIRE = 3
RES_DONE = 0
RES_PARKED = 1
RES_RETRY = 2

# fields of leaf_op_t below the window entry: replay (1), then the block
# and, after block, offset, generation (12) and owner (6), the deadline (32)
OWNER_BITS = 6
GEN_BITS = 12

KINDS = ("held", "in flight", "missed", "on chip")


class Expire:
    """One EXPIRE of a block and deadline at the leaf cache."""

    def __init__(self, block, deadline, cycle):
        self.block = block
        self.deadline = deadline
        self.arrived = cycle
        self.result = None
        self.replayed = None
        self.retries = 0
        self.kind = None


class GroupProbe:
    """EXPIREs from their first handshake into the leaf cache to their first
    result that is not a retry, prefetch requests from the root, and the
    block reads of the memory port.

    Only the nets between units and the memory port are read, so the same
    probe serves every design of the units behind them.
    """

    def __init__(self, bench):
        self.bench = bench
        dut = bench.dut
        geo = bench.geo
        self.op_bits = len(dut.order_lcache_op)
        self.result_bits = len(dut.lcache_order_result)
        self.block_bits = geo.slot_bits - geo.d_bits
        # handover, kind, window entry and replay lead the operation
        self.win_bits = self.op_bits - 75 - geo.slot_bits
        self.kind_shift = self.op_bits - 5
        self.win_shift = self.kind_shift - self.win_bits
        self.replay_shift = self.win_shift - 1
        self.block_shift = self.replay_shift - self.block_bits
        self.deadline_shift = self.block_shift - geo.d_bits - GEN_BITS - OWNER_BITS - 32
        self.has_deadline = hasattr(dut, "root_lcache_prefetch_deadline")
        self.expires = []
        self.prefetches = []
        self.flight = {}
        self.held_off = 0
        self.log = ReadLog(bench)
        self.running = True
        cocotb.start_soon(self._watch())

    def stop(self):
        self.running = False
        self.log.close()

    def _field(self, value, shift, bits):
        return (value >> shift) & ((1 << bits) - 1)

    async def _watch(self):
        dut = self.bench.dut
        edge = FallingEdge(dut.clk)
        while self.running:
            await edge
            if not int(dut.rst_n.value):
                self.flight.clear()
                continue
            cycle = self.bench.cycle
            if int(dut.root_lcache_prefetch_valid.value) \
                    and int(dut.lcache_root_prefetch_ready.value):
                deadline = int(dut.root_lcache_prefetch_deadline.value) \
                    if self.has_deadline else None
                self.prefetches.append((cycle, int(dut.root_lcache_prefetch_block.value),
                                        deadline))

            # results return in issue order, so one sampled before the
            # handshake of this edge belongs to an earlier issue
            if int(dut.lcache_order_result_valid.value):
                value = int(dut.lcache_order_result.value)
                win = value >> (self.result_bits - self.win_bits)
                result = (value >> (self.result_bits - self.win_bits - 2)) & 3
                expire = self.flight.pop(win, None)
                if expire is not None:
                    if result == RES_RETRY:
                        expire.retries += 1
                    else:
                        expire.result = result

            if not int(dut.order_lcache_op_valid.value):
                continue
            op = int(dut.order_lcache_op.value)
            if not int(dut.lcache_order_op_ready.value):
                if self._field(op, self.kind_shift, 4) == OP_EXPIRE:
                    self.held_off += 1
                continue
            if self._field(op, self.kind_shift, 4) != OP_EXPIRE:
                continue
            win = self._field(op, self.win_shift, self.win_bits)
            block = self._field(op, self.block_shift, self.block_bits)
            deadline = self._field(op, self.deadline_shift, 32)
            if self._field(op, self.replay_shift, 1):
                parked = next((item for item in reversed(self.expires)
                               if item.block == block and item.deadline == deadline
                               and item.result == RES_PARKED and item.replayed is None), None)
                if parked is not None:
                    parked.replayed = cycle
                continue
            retried = next((item for item in reversed(self.expires)
                            if item.block == block and item.deadline == deadline
                            and item.result is None and item.retries), None)
            expire = retried or Expire(block, deadline, cycle)
            if retried is None:
                self.expires.append(expire)
            self.flight[win] = expire

    # ------------------------------------------------------------------------
    # What each EXPIRE found
    # ------------------------------------------------------------------------

    def classify(self, expire):
        """held: parked on a fill whose data had arrived; in flight: parked
        on a read still open; missed: parked, and its block read after it
        arrived; on chip: executed at once."""
        if expire.result is None:
            return None
        if expire.result == RES_DONE:
            return "on chip"
        # a read counts as the EXPIRE's own until its replay, or until the
        # next EXPIRE of the block where it never replayed
        end = expire.replayed
        if end is None:
            following = [item.arrived for item in self.expires
                         if item.block == expire.block and item.arrived > expire.arrived]
            end = min(following) if following else None
        reads = self.log.reads.get(expire.block, [])
        if any(read[0] >= expire.arrived and (end is None or read[0] <= end) for read in reads):
            return "missed"
        before = self.log.latest_before(expire.block, expire.arrived)
        if before is not None and (before[1] is None or before[1] > expire.arrived):
            return "in flight"
        return "held"

    def counts(self, expires):
        found = dict.fromkeys(KINDS, 0)
        found["no result"] = 0
        for expire in expires:
            kind = self.classify(expire)
            found[kind or "no result"] += 1
        return found

    def of_deadline(self, deadline):
        return [expire for expire in self.expires if expire.deadline == deadline]

    def reads(self, block, first, last):
        """Reads of block started inside [first, last], as [start, data]."""
        return [read for read in self.log.reads.get(block, []) if first <= read[0] <= last]
