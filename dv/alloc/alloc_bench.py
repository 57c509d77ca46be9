# ============================================================================
# alloc_bench.py
# Window and leaf-cache stand-ins around utm_alloc
# ============================================================================

import os
import random
import sys
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "order"))

from order_model import ARMED, FREE, GEN_MASK, RESERVED, Formats, Geometry, Leaf  # noqa: E402


class AllocBench:
    """Plays the window (takes, harvest acceptance) and the leaf cache (harvests,
    count deltas, line notices) against a leaf model written from the specification."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.geometry = Geometry()
        self.formats = Formats(self.geometry)
        self.random = random.Random(seed)
        self.leaf = Leaf(self.geometry)
        self.cycle = 0
        self.stopped = False
        self.enable = 1
        self.harvest_asked = []

        # window side
        self.take_rate = 0.0
        self.takes_wanted = 0
        self.harvest_ready_rate = 1.0
        self.harvest_latency = (2, 8)
        self.taken = []
        self.requests = []
        self.credits = 0
        self.return_credits = False

        # leaf side
        self.pending = deque()
        self.handovers = deque()
        self.counts = deque()
        self.notices = deque()
        self.lines = {}
        self.shown = {}
        self.deferred = None
        # a line brought in for a result leaves again at once unless a test
        # keeps it
        self.transient_lines = True
        self.harvest_start = 0
        self.in_flight = 0
        self.errors = []
        self.full_seen = []

        # fences and sweep reads
        self.fenced = set()
        self.fences = deque()
        self.fence_cycle = {}
        self.sweep_rows = deque()
        self.sweep_reads = []
        self.sweep_answers = []
        self.fence_on_harvest = False
        self.same_cycle_fence = None
        self.silent_fenced = False

        # results held back, and released one at a time in the cycle that
        # the window takes the last slot held, or a fence one cycle after
        # the next result with slots
        self.hold_results = False
        self.release_on_last_take = False
        self.fence_after_harvest = False
        self.late_fence = None
        self.next_late_fence = None

        # slots the allocator has been told of, free or held, at the end of
        # each cycle; FULL in the next cycle needs none
        self.available_before = 0

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("order_alloc_stash_take", "order_alloc_harvest_ready",
                     "lcache_alloc_harvest_valid", "lcache_alloc_count_valid",
                     "lcache_alloc_line_valid", "lcache_alloc_harvest", "lcache_alloc_count",
                     "lcache_alloc_line", "enable", "lcache_alloc_fence_valid",
                     "lcache_alloc_fence", "sweep_alloc_rd_valid", "sweep_alloc_rd_row"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await RisingEdge(dut.clk)

    async def wait_init(self, limit=10000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if int(self.dut.init_done.value):
                return
        raise AssertionError("initialization walk never ended")

    # ------------------------------------------------------------------------
    # Leaf actions
    # ------------------------------------------------------------------------

    def block_free(self, block):
        d = self.geometry.d
        return sum(self.leaf.entry(s).state == FREE for s in range(block * d, block * d + d))

    def total_free(self):
        d = self.geometry.d
        occupied = sum(1 for e in self.leaf.entries.values() if e.state != FREE)
        return self.geometry.blocks * d - occupied

    def held(self):
        """RESERVED slots of unfenced blocks whose result has been sent."""
        d = self.geometry.d
        fenced = self.fenced | {f["block"] for f in self.fences}
        unsent = {h["block"] * d + h["offset0"] for h in self.handovers if h["valid"]}
        return sum(1 for slot, e in self.leaf.entries.items()
                   if e.state == RESERVED and slot // d not in fenced and slot not in unsent)

    def available(self):
        """FREE slots whose count change has been sent, and slots held, outside
        fenced blocks and blocks with a fence notice still to send."""
        d = self.geometry.d
        fenced = self.fenced | {f["block"] for f in self.fences}
        busy = sum(1 for slot, e in self.leaf.entries.items()
                   if e.state != FREE and slot // d not in fenced)
        free = (self.geometry.blocks - len(fenced)) * d - busy
        unsent = sum(c["amount"] for c in self.counts if not c["dec"] and c["block"] not in fenced)
        return free - unsent + self.held()

    def notify_line(self, block):
        for line, resident_block in self.lines.items():
            if resident_block == block:
                self.notices.append(dict(line=line, resident=1, block=block,
                                         free_count=self.block_free(block)))

    def install(self, line, block):
        self.lines[line] = block
        self.notices.append(dict(line=line, resident=1, block=block,
                                 free_count=self.block_free(block)))

    def evict(self, line):
        block = self.lines.pop(line)
        self.notices.append(dict(line=line, resident=0, block=block, free_count=0))

    def bring_in(self, rsp):
        """A result comes from a line that holds its block. Returns the notice
        that installs the block in this cycle, or an eviction that makes room,
        with the result held back to the next cycle."""
        block = rsp["block"]
        line = next((l for l, b in self.lines.items() if b == block), None)
        if line is None:
            free = [l for l in range(self.geometry.cache_blocks) if l not in self.lines]
            line = free[0] if free else None
        if line is not None:
            self.lines[line] = block
            if self.transient_lines:
                self.evict(line)
            return dict(line=line, resident=1, block=block,
                        free_count=self.block_free(block)), rsp
        victim = self.random.choice(sorted(self.lines))
        old = self.lines.pop(victim)
        self.deferred = rsp
        return dict(line=victim, resident=0, block=old, free_count=0), None

    def occupy(self, slot, gen=0):
        """Arm a slot before the run, with its count taken from the tree."""
        entry = self.leaf.entry(slot)
        assert entry.state == FREE
        entry.state, entry.gen = ARMED, gen
        self.counts.append(dict(block=slot // self.geometry.d, dec=1, amount=1))

    def stop(self, slot):
        entry = self.leaf.entry(slot)
        assert entry.state == ARMED
        entry.state = FREE
        block = slot // self.geometry.d
        self.counts.append(dict(block=block, dec=0, amount=1))
        self.notify_line(block)

    def fence(self, block):
        """A fill error fences the block: its FREE count leaves the tree."""
        self.fenced.add(block)
        self.fences.append(dict(block=block, fenced=1, free_count=0))

    def fence_clear(self, block):
        """A fence clear frees every ARMED and RESERVED entry and recounts."""
        d = self.geometry.d
        for slot in range(block * d, block * d + d):
            entry = self.leaf.entry(slot)
            if entry.state != FREE:
                entry.state = FREE
        self.fenced.discard(block)
        self.fences.append(dict(block=block, fenced=0, free_count=d))

    def sweep_read(self, row):
        self.sweep_rows.append(row)

    def used_bits(self, row):
        """Bit i: block row x D + i has fewer than D FREE entries, or is fenced."""
        d = self.geometry.d
        bits = 0
        for i in range(d):
            block = row * d + i
            if block < self.geometry.blocks and (block in self.fenced
                                                 or self.block_free(block) < d):
                bits |= 1 << i
        return bits

    def hand_over(self, slot=None):
        """A STOP that uses a held credit: its ARMED slot turns RESERVED with
        no count change, or with no slot the credit comes back alone."""
        assert self.credits, "no handover credit held"
        self.credits -= 1
        if slot is None:
            self.handovers.append(dict(handover=1, block=0, valid=0))
            return
        entry = self.leaf.entry(slot)
        assert entry.state == ARMED
        entry.state = RESERVED
        self.handovers.append(dict(handover=1, block=slot // self.geometry.d, valid=1,
                                   offset0=slot % self.geometry.d, gen0=entry.gen))

    def execute_harvest(self, block):
        if block in self.fenced:
            return None if self.silent_fenced else dict(block=block, valid=0)
        self.harvest_start = (self.harvest_start + 5) % self.geometry.d
        taken = self.leaf.harvest(block, self.harvest_start)
        rsp = dict(block=block, valid=(1 << len(taken)) - 1)
        for k, (slot, gen) in enumerate(taken):
            rsp[f"offset{k}"] = slot % self.geometry.d
            rsp[f"gen{k}"] = gen
        if taken:
            self.counts.append(dict(block=block, dec=1, amount=len(taken)))
            self.notify_line(block)
        return rsp

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------

    async def run(self):
        dut = self.dut
        f = self.formats
        while not self.stopped:
            if self.cycle:
                await FallingEdge(dut.clk)
                if self.stopped:
                    break
            self.cycle += 1
            cycle = self.cycle

            dut.enable.value = self.enable

            harvest_ready = int(self.random.random() < self.harvest_ready_rate)
            dut.order_alloc_harvest_ready.value = harvest_ready

            # a held result goes out with the take that empties the stash
            release = not self.hold_results
            if self.hold_results and self.release_on_last_take and self.takes_wanted \
                    and int(dut.alloc_order_stash_valid.value) and self.held() == 1:
                release = True
                self.release_on_last_take = False

            rsp = None
            if self.deferred is not None:
                rsp, self.deferred = self.deferred, None
            elif release and self.pending and (self.pending[0][0] <= cycle or self.hold_results):
                _, block = self.pending.popleft()
                rsp = self.execute_harvest(block)
            elif release and self.handovers:
                rsp = self.handovers.popleft()
            elif self.return_credits and self.credits and self.random.random() < 0.25:
                self.credits -= 1
                rsp = dict(handover=1, block=0, valid=0)
            forced = None
            if rsp is not None and rsp["valid"] and not self.shown.get(rsp["block"]):
                forced, rsp = self.bring_in(rsp)
            if rsp is not None and rsp["valid"] and self.fence_on_harvest:
                self.fence_on_harvest = False
                self.same_cycle_fence = rsp["block"]
                self.fenced.add(rsp["block"])
                self.fences.appendleft(dict(block=rsp["block"], fenced=1, free_count=0))
            if rsp is not None and rsp["valid"] and self.fence_after_harvest:
                self.fence_after_harvest = False
                self.next_late_fence = (cycle + 1, rsp["block"])
            dut.lcache_alloc_harvest_valid.value = int(rsp is not None)
            if rsp is not None:
                dut.lcache_alloc_harvest.value = f.harvest_rsp.pack(**rsp)

            count = self.counts.popleft() if self.counts else None
            dut.lcache_alloc_count_valid.value = int(count is not None)
            if count is not None:
                dut.lcache_alloc_count.value = f.count.pack(**count)

            if self.next_late_fence is not None and self.next_late_fence[0] == cycle:
                _, block = self.next_late_fence
                self.next_late_fence = None
                self.late_fence = block
                self.fenced.add(block)
                self.fences.appendleft(dict(block=block, fenced=1, free_count=0))
            fence = self.fences.popleft() if self.fences else None
            dut.lcache_alloc_fence_valid.value = int(fence is not None)
            if fence is not None:
                dut.lcache_alloc_fence.value = f.fence.pack(**fence)
                if fence["fenced"]:
                    self.fence_cycle[fence["block"]] = cycle
                else:
                    self.fence_cycle.pop(fence["block"], None)

            row = self.sweep_rows[0] if self.sweep_rows else None
            dut.sweep_alloc_rd_valid.value = int(row is not None)
            if row is not None:
                dut.sweep_alloc_rd_row.value = row

            if forced is not None:
                notice = forced
            else:
                notice = self.notices.popleft() if self.notices else None
            dut.lcache_alloc_line_valid.value = int(notice is not None)
            if notice is not None:
                dut.lcache_alloc_line.value = f.line.pack(**notice)
                self.shown[notice["block"]] = notice["resident"]

            # the stash head and full are registered, so they are read before the edge
            take = 0
            if int(dut.alloc_order_stash_valid.value) and int(dut.init_done.value):
                if self.takes_wanted > 0 or self.random.random() < self.take_rate:
                    take = 1
                    stash = f.stash.unpack(int(dut.alloc_order_stash.value))
                    self.take(cycle, stash["slot"], stash["gen"])
            dut.order_alloc_stash_take.value = take
            available = self.available()

            await ReadOnly()
            full = int(dut.alloc_order_full.value)
            if full and self.available_before:
                self.errors.append(f"cycle {cycle}: FULL with {self.available_before} slots "
                                   f"free or held")
            self.available_before = available
            if row is not None and int(dut.alloc_sweep_rd_ready.value):
                self.sweep_rows.popleft()
                self.sweep_reads.append((cycle, row))
            if int(dut.alloc_sweep_rd_valid.value):
                self.sweep_answers.append((cycle, int(dut.alloc_sweep_rd_used.value)))
            self.full_seen.append((cycle, full))
            if int(dut.alloc_order_harvest_valid.value):
                self.harvest_asked.append(cycle)
            if int(dut.alloc_order_harvest_valid.value) and harvest_ready:
                request = f.harvest.unpack(int(dut.alloc_order_harvest.value))
                if request["handover"]:
                    self.credits += 1
                else:
                    block = request["block"]
                    self.requests.append((cycle, block))
                    self.pending.append((cycle + self.random.randint(*self.harvest_latency),
                                         block))

    def take(self, cycle, slot, gen):
        entry = self.leaf.entry(slot)
        fenced_at = self.fence_cycle.get(slot // self.geometry.d)
        if fenced_at is not None and fenced_at < cycle:
            self.errors.append(f"cycle {cycle}: slot {slot} handed out after its block "
                               f"was fenced at cycle {fenced_at}")
        if entry.state != RESERVED:
            self.errors.append(f"cycle {cycle}: slot {slot} handed out while not RESERVED")
        elif gen != (entry.gen + 1) & GEN_MASK:
            self.errors.append(f"cycle {cycle}: slot {slot} generation {gen}, "
                               f"expected {(entry.gen + 1) & GEN_MASK}")
        entry.state, entry.gen = ARMED, gen
        self.taken.append((cycle, slot, gen))
        if self.takes_wanted:
            self.takes_wanted -= 1
