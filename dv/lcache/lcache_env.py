# ============================================================================
# lcache_env.py
# Leaf cache testbench: window stand-in, memory shim and checks
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

from lcache_model import (ENT_RESERVED, ERR_FILL, ERR_WRITEBACK, EV_LOST, Entry, Geometry,
                          LeafModel, OP_EXPIRE, OP_FENCE_CLEAR, OP_HARVEST, OP_START, OP_STOP,
                          Outcome, RES_DONE, RES_PARKED, RES_RETRY, ST_FENCED)

LEAF_BASE = 0x10000
MSHRS = 16
WB_ENTRIES = 16


class CheckError(AssertionError):
    pass


class Env:
    """Drives the unit like the window does and checks every output against
    the reference model as it appears."""

    def __init__(self, dut, read_latency=20, write_latency=20, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.geo = None
        self.now = 1000
        self.cycle = 0
        self.room = 1
        self.event_ready_chance = 1.0
        self.w_ready_chance = 1.0
        self.hold_reads = False
        self.read_credit = 0
        # arready is held low while this many reads are out, None for never
        self.read_limit = None
        # the window's pick: a ready EXPIRE ahead of other operations
        self.expire_first = False
        self.hold_replays = set()
        self.offer_expire_anyway = False
        self.prefetch_lead = 4096
        self.fill_errors = set()
        self.wb_errors = set()
        self.errors = []
        self.reset_state()

    def reset_state(self):
        self.seq = 0
        self.win_free = deque(range(64))
        self.pending = []
        self.current = None
        self.inflight = deque()
        self.parked = {}
        self.prefetches = deque()
        self.prefetch_current = None
        self.prefetch_deadline = 0
        # deadline of the group the root has decided, None when none is out
        self.group = None
        self.expect_updates = deque()
        self.expect_events = deque()
        self.resident = {}
        self.dirty = {}
        self.wb_expect = {}
        self.expect_w = deque()
        self.mem_ar = deque()
        self.mem_aw = deque()
        self.mem_w = deque()
        self.r_queue = deque()
        self.b_queue = deque()
        self.read_block = {}
        self.reads_out = set()
        self.write_block = {}
        self.write_row = {}
        self.failed_rows = {}
        self.evicted_rows = {}
        self.start_writes = []
        self.single_ids = set()
        self.outcomes = {}
        self.fences = []
        self.errors_seen = []
        self.log = []
        self.results = []
        self.harvested = deque()
        self.handed = []
        self.events_seen = 0
        self.updates_seen = 0

    # ------------------------------------------------------------------------
    # Start-up
    # ------------------------------------------------------------------------

    async def start(self):
        dut = self.dut
        for name in ("op_valid", "prefetch_valid", "r_valid", "b_valid", "mem_arvalid",
                     "mem_awvalid", "mem_wvalid"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        dut.leaf_base.value = LEAF_BASE
        dut.now.value = self.now
        dut.event_room.value = 1
        dut.event_ready.value = 1
        dut.ar_ready.value = 1
        dut.aw_ready.value = 1
        dut.w_ready.value = 1
        dut.mem_rready.value = 1
        dut.mem_bready.value = 1
        dut.op.value = 0
        dut.prefetch_block.value = 0
        dut.prefetch_deadline.value = 0
        dut.group_valid.value = 0
        dut.group_deadline.value = 0
        dut.r.value = 0
        dut.b.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.geo = Geometry(int(dut.geo_d.value), int(dut.geo_levels.value),
                            int(dut.geo_cache_blocks.value))
        self.model = LeafModel(self.geo)
        size = LEAF_BASE + self.geo.blocks * self.geo.block_bytes
        await RisingEdge(dut.clk)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "mem"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=size)
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.loop())
        await self.wait_until(lambda: int(dut.init_done.value) == 1, 100)

    async def reset(self, cycles=3):
        """Reset in mid-traffic. Memory keeps its contents."""
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.reset_state()
        self.model = LeafModel(self.geo)
        self.dut.rst_n.value = 1

    # ------------------------------------------------------------------------
    # Memory image
    # ------------------------------------------------------------------------

    def block_address(self, block):
        return LEAF_BASE + block * self.geo.block_bytes

    def load_block(self, block, entries):
        self.model.load(block, entries, self.now)
        self.ram.write(self.block_address(block), self.model.row_bytes(block))

    def memory_entries(self, block):
        data = self.ram.read(self.block_address(block), self.geo.block_bytes)
        return [Entry.decode(int.from_bytes(data[8 * i:8 * i + 8], "little"))
                for i in range(self.geo.d)]

    # ------------------------------------------------------------------------
    # Window stand-in
    # ------------------------------------------------------------------------

    def issue(self, kind, block, offset=0, gen=0, owner=0, deadline=0, tag=0, gate=0,
              gate_id=0, replay=0, free_order=False, handover=0):
        op = dict(kind=kind, block=block, offset=offset, gen=gen, owner=owner,
                  deadline=deadline & 0xFFFFFFFF, tag=tag, gate=gate, gate_id=gate_id,
                  replay=replay, seq=self.seq, free_order=free_order, handover=handover)
        self.seq += 1
        self.pending.append(op)
        return op

    def next_op(self):
        if self.expire_first:
            op = self.first_ready(lambda op: op["kind"] == OP_EXPIRE)
            if op is not None:
                return op
        return self.first_ready(lambda op: True)

    def first_ready(self, wanted):
        """The oldest ready operation that is wanted. Operations passed over
        hold their block, so one block keeps window order."""
        held = set()
        for op in self.pending:
            if op["kind"] == OP_EXPIRE and not self.room and not self.offer_expire_anyway:
                held.add(op["block"])
            parked = bool(self.parked.get(op["block"]))
            if op["replay"] and op["block"] in self.hold_replays:
                held.add(op["block"])
                continue
            if op["free_order"] or (op["block"] not in held and (op["replay"] or not parked)):
                if wanted(op):
                    return op
            held.add(op["block"])
        return None

    def fields(self, op):
        return {name: op[name] for name in ("handover", "kind", "win", "replay", "block", "offset",
                                            "gen", "owner", "deadline", "tag", "gate", "gate_id")}

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------

    async def loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if int(dut.rst_n.value) == 0:
                if int(dut.op_ready.value) or int(dut.prefetch_ready.value):
                    self.errors.append(f"cycle {self.cycle}: ready while in reset")
                for name in ("op_valid", "prefetch_valid", "r_valid", "b_valid", "mem_arvalid",
                             "mem_awvalid", "mem_wvalid"):
                    getattr(dut, name).value = 0
                continue
            self.drive()
            await ReadOnly()
            try:
                self.sample()
            except AssertionError as error:
                self.errors.append(f"cycle {self.cycle}: {error}")

    def drive(self):
        dut = self.dut
        dut.now.value = self.now
        dut.event_room.value = self.room
        dut.event_ready.value = int(self.rng.random() < self.event_ready_chance)
        dut.w_ready.value = int(self.rng.random() < self.w_ready_chance)
        dut.group_valid.value = int(self.group is not None)
        dut.ar_ready.value = int(self.read_limit is None or len(self.reads_out) < self.read_limit)
        if self.group is not None:
            dut.group_deadline.value = self.group & 0xFFFFFFFF

        if self.current is None:
            op = self.next_op()
            if op is not None:
                self.pending.remove(op)
                # an operation keeps its window entry until it completes
                if "win" not in op:
                    op["win"] = self.win_free.popleft()
                self.current = op
        dut.op_valid.value = int(self.current is not None)
        if self.current is not None:
            dut.op.value = self.geo.op.pack(**self.fields(self.current))

        # a prefetch is a block, or a block and the deadline it was listed for
        if self.prefetch_current is None and self.prefetches:
            item = self.prefetches.popleft()
            if not isinstance(item, tuple):
                item = (item, self.now + self.prefetch_lead)
            self.prefetch_current = item[0]
            self.prefetch_deadline = item[1] & 0xFFFFFFFF
        dut.prefetch_valid.value = int(self.prefetch_current is not None)
        if self.prefetch_current is not None:
            dut.prefetch_block.value = self.prefetch_current
            dut.prefetch_deadline.value = self.prefetch_deadline

        # read data and write responses, never stalled by the unit
        if self.r_queue:
            beat = self.r_queue.popleft()
            dut.r_valid.value = 1
            dut.r.value = self.geo.rbeat.pack(**beat)
            if beat["last"]:
                self.reads_out.discard(beat["id"])
                self.log.append(("r", self.cycle, self.read_block[beat["id"]]))
        else:
            dut.r_valid.value = 0
        if self.b_queue and self.b_queue[0][0] <= self.cycle:
            dut.b_valid.value = 1
            dut.b.value = self.geo.bresp.pack(**self.b_queue.popleft()[1])
        else:
            dut.b_valid.value = 0

        # memory side
        if self.mem_ar and self.mem_ar[0][0] <= self.cycle and self.reads_open():
            self.drive_addr("ar", self.mem_ar[0][1])
        else:
            dut.mem_arvalid.value = 0
        if self.mem_aw and self.mem_aw[0][0] <= self.cycle:
            self.drive_addr("aw", self.mem_aw[0][1])
        else:
            dut.mem_awvalid.value = 0
        if self.mem_w:
            beat = self.mem_w[0]
            dut.mem_wvalid.value = 1
            dut.mem_wdata.value = beat["data"]
            dut.mem_wstrb.value = beat["strb"]
            dut.mem_wlast.value = beat["last"]
        else:
            dut.mem_wvalid.value = 0

    def reads_open(self):
        # while reads are held, read_credit lets that many through in order
        return not self.hold_reads or self.read_credit > 0

    def drive_addr(self, channel, addr):
        dut = self.dut
        getattr(dut, f"mem_{channel}valid").value = 1
        getattr(dut, f"mem_{channel}id").value = addr["id"]
        getattr(dut, f"mem_{channel}addr").value = addr["addr"]
        getattr(dut, f"mem_{channel}len").value = addr["len"]
        getattr(dut, f"mem_{channel}size").value = addr["size"]
        getattr(dut, f"mem_{channel}burst").value = 1

    def sample(self):
        dut = self.dut
        geo = self.geo

        def fire(valid, ready):
            return int(getattr(dut, valid).value) == 1 and int(getattr(dut, ready).value) == 1

        if self.current is not None and fire("op_valid", "op_ready"):
            self.current.setdefault("issued", []).append(self.cycle)
            self.inflight.append(self.current)
            self.current = None
        if self.prefetch_current is not None and fire("prefetch_valid", "prefetch_ready"):
            self.log.append(("prefetch", self.cycle, self.prefetch_current))
            self.prefetch_current = None

        # client side of the memory master
        if fire("ar_valid", "ar_ready"):
            addr = geo.addr.unpack(int(dut.ar.value))
            block = self.check_addr(addr)
            assert addr["id"] < MSHRS, "read ID is not a miss register"
            # reads of one ID return in order, so an ID is never reused early
            assert addr["id"] not in self.reads_out, f"read ID {addr['id']} reused while its read is out"
            self.reads_out.add(addr["id"])
            self.read_block[addr["id"]] = block
            self.log.append(("ar", self.cycle, block))
            self.mem_ar.append((self.cycle + self.read_latency, addr))
        if fire("aw_valid", "aw_ready"):
            addr = geo.addr.unpack(int(dut.aw.value))
            block = self.check_addr(addr)
            assert addr["id"] < WB_ENTRIES, "write ID is not a writeback entry"
            self.write_block[addr["id"]] = block
            self.log.append(("aw", self.cycle, block))
            self.mem_aw.append((self.cycle + self.write_latency, addr))
            self.expect_burst(block, addr["id"])
        if fire("w_valid", "w_ready"):
            beat = geo.wbeat.unpack(int(dut.w.value))
            self.log.append(("w", self.cycle, beat["strb"]))
            self.check_beat(beat)
            self.mem_w.append(beat)

        # memory side
        if self.mem_ar and fire("mem_arvalid", "mem_arready") and self.reads_open():
            self.mem_ar.popleft()
            if self.hold_reads:
                self.read_credit -= 1
        if self.mem_aw and fire("mem_awvalid", "mem_awready"):
            self.mem_aw.popleft()
        if self.mem_w and fire("mem_wvalid", "mem_wready"):
            self.mem_w.popleft()
        if int(dut.mem_rvalid.value) == 1:
            ident = int(dut.mem_rid.value)
            block = self.read_block[ident]
            resp = int(dut.mem_rresp.value)
            if block in self.fill_errors:
                resp = 2
            self.r_queue.append(dict(id=ident, data=int(dut.mem_rdata.value), resp=resp,
                                     last=int(dut.mem_rlast.value)))
        if int(dut.mem_bvalid.value) == 1:
            ident = int(dut.mem_bid.value)
            block = self.write_block[ident]
            resp = 2 if block in self.wb_errors else int(dut.mem_bresp.value)
            row = self.write_row.pop(ident)
            if resp != 0:
                self.failed_rows.setdefault(block, deque()).append(row)
            self.log.append(("b", self.cycle, block))
            self.b_queue.append((self.cycle, dict(id=ident, resp=resp)))

        # unit outputs, the result first because its notices share the cycle
        outcome = None
        if int(dut.result_valid.value) == 1:
            outcome = self.on_result()
        else:
            assert int(dut.harvest_valid.value) == 0, "harvest notice without a result"
            assert int(dut.count_valid.value) == 0, "count notice without a result"
        if int(dut.fill_valid.value) == 1:
            block = int(dut.fill.value)
            ops = self.parked.pop(block, [])
            assert ops, f"fill notice for block {block} with nothing parked"
            for op in ops:
                op["replay"] = 1
                self.pending.append(op)
            self.pending.sort(key=lambda op: op["seq"])
            self.log.append(("fill", self.cycle, block))
        if int(dut.line_valid.value) == 1:
            self.on_line(geo.line.unpack(int(dut.line.value)), outcome)
        if int(dut.fence_valid.value) == 1:
            self.on_fence(geo.fence.unpack(int(dut.fence.value)), outcome)
        else:
            assert int(dut.err_valid.value) == 0, "error report without a fence"
        if int(dut.upd_valid.value) == 1:
            actual = geo.upd.unpack(int(dut.upd.value))
            assert self.expect_updates, f"unexpected update {actual}"
            expect = self.expect_updates.popleft()
            if not expect["gate"]:
                actual["gate_id"] = None
            assert actual == expect, f"update {actual}, expected {expect}"
            self.updates_seen += 1
        if fire("event_valid", "event_ready"):
            actual = geo.event.unpack(int(dut.event_data.value))
            # LOST events lie outside the deadline order and may pass others,
            # and those of STARTs may pass those of a block
            same = [e for e in self.expect_events if e["status"] == actual["status"]]
            assert same, f"unexpected event {actual}"
            singles = [e for e in same if id(e) in self.single_ids]
            blocks = [e for e in same if id(e) not in self.single_ids]
            heads = singles[:1] + blocks[:1] if actual["status"] == EV_LOST else same[:1]
            expect = next((e for e in heads if e == actual), heads[0])
            self.single_ids.discard(id(expect))
            self.expect_events.remove(expect)
            assert actual == expect, f"event {actual}, expected {expect}"
            self.events_seen += 1
            if actual["status"] == EV_LOST:
                self.log.append(("lost", self.cycle, actual["slot"]))

    def check_addr(self, addr):
        geo = self.geo
        offset = addr["addr"] - LEAF_BASE
        assert offset >= 0 and offset % geo.block_bytes == 0, f"address {addr['addr']:#x}"
        assert addr["len"] == geo.beats - 1, "burst length"
        assert addr["size"] == (5 if geo.d == 4 else 6), "burst size"
        return offset // geo.block_bytes

    def expect_burst(self, block, ident):
        """A writeback address. Its beats are matched at the end of the burst
        against the writes the model expects of the block, because entries of
        one block may be sent in any order."""
        self.expect_w.append(dict(block=block, ident=ident, beats=[]))

    def burst_beats(self, block, written, entries):
        """Beats with strobes on exactly the written entries, carrying their
        values."""
        lane = self.block_address(block) % 64
        beats = [dict(strb=0, data=0, last=int(n == self.geo.beats - 1))
                 for n in range(self.geo.beats)]
        for offset in written:
            position = lane + 8 * offset
            beat = beats[position // 64]
            byte = position % 64
            beat["strb"] |= 0xFF << byte
            beat["data"] |= entries[offset].encode() << (8 * byte)
        return beats

    def beats_match(self, expect, actual):
        for want, got in zip(expect, actual):
            if got["strb"] != want["strb"] or got["last"] != want["last"]:
                return False
            mask = 0
            for byte in range(64):
                if want["strb"] >> byte & 1:
                    mask |= 0xFF << (8 * byte)
            if got["data"] & mask != want["data"]:
                return False
        return True

    def check_beat(self, beat):
        """Beats of a writeback: strobes on exactly the entries written while
        the block was resident, with the values they had at eviction, or on
        the one entry of a START delivered LOST at a fence."""
        assert self.expect_w, "write beat without a writeback address"
        burst = self.expect_w[0]
        burst["beats"].append(beat)
        if len(burst["beats"]) < self.geo.beats:
            assert beat["last"] == 0, f"block {burst['block']}: early last beat"
            return
        self.expect_w.popleft()
        block = burst["block"]
        candidates = self.wb_expect.get(block, [])
        assert candidates, f"writeback of block {block}, which was not changed"
        for index, (written, entries, row) in enumerate(candidates):
            if self.beats_match(self.burst_beats(block, written, entries), burst["beats"]):
                del candidates[index]
                self.write_row[burst["ident"]] = row
                return
        strobes = [f"{item['strb']:#x}" for item in burst["beats"]]
        raise AssertionError(f"writeback of block {block} with strobes {strobes} matches none "
                             f"of the {len(candidates)} writes expected")

    def on_result(self):
        dut = self.dut
        geo = self.geo
        assert self.inflight, "result with nothing issued"
        op = self.inflight.popleft()
        result = geo.result.unpack(int(dut.result.value))
        assert result["win"] == op["win"], "results out of issue order"
        self.results.append((op, result["result"], result["status"], self.cycle))
        handover = None
        if op["kind"] == OP_STOP and op["handover"]:
            assert int(dut.harvest_valid.value) == 1, "STOP with handover without its notice"
            notice = geo.harvest.unpack(int(dut.harvest.value))
            assert notice["handover"] == 1 and (notice["valid"] == 0 or notice["block"] == op["block"])
            handover = [notice[f"offset{k}"] for k in range(4) if notice["valid"] >> k & 1]
            if handover:
                assert result["result"] == RES_DONE, "slot handed over by a STOP that did not run"
                assert op["block"] not in self.model.fenced, "slot handed over from a fenced block"
                entries = self.model.entries(op["block"])
                assert notice["gen0"] == entries[handover[0]].gen, "handover generation"
                self.handed.append((op["block"], handover[0], op["offset"]))
        if result["result"] == RES_PARKED:
            self.parked.setdefault(op["block"], []).append(op)
            if op["kind"] == OP_EXPIRE:
                # the block's last-level entry is hidden until the EXPIRE runs
                self.expect_updates.append(dict(upd=1, node=op["block"], valid=0, deadline=0,
                                                slot=0, pop=0, gate=0, gate_id=None))
            return None
        if result["result"] == RES_RETRY:
            op["free_order"] = False
            self.pending.append(op)
            self.pending.sort(key=lambda op: op["seq"])
            return None
        assert result["result"] == RES_DONE, f"result code {result['result']}"
        self.win_free.append(op["win"])

        harvest = handover
        fenced = op["block"] in self.model.fenced
        if op["kind"] == OP_HARVEST and fenced:
            assert int(dut.harvest_valid.value) == 1, "HARVEST without its notice"
            notice = geo.harvest.unpack(int(dut.harvest.value))
            assert notice["valid"] == 0, "HARVEST of a fenced block reserved slots"
        elif op["kind"] == OP_HARVEST:
            assert int(dut.harvest_valid.value) == 1, "HARVEST without its notice"
            notice = geo.harvest.unpack(int(dut.harvest.value))
            assert notice["block"] == op["block"]
            harvest = [notice[f"offset{k}"] for k in range(4) if notice["valid"] >> k & 1]
            entries = self.model.entries(op["block"])
            for k in range(4):
                if notice["valid"] >> k & 1:
                    offset = notice[f"offset{k}"]
                    assert notice[f"gen{k}"] == entries[offset].gen, "harvest generation"
                    self.harvested.append((op["block"], offset, entries[offset].gen))
        elif handover is None:
            assert int(dut.harvest_valid.value) == 0, "harvest notice for another kind"

        if op["kind"] == OP_FENCE_CLEAR and fenced and op["block"] in self.fill_errors:
            outcome = Outcome(status=ST_FENCED)
        else:
            outcome = self.model.apply(op, self.now, harvest)
        expect_status = outcome.status
        assert result["freed"] == outcome.freed, \
            f"freed {result['freed']}, expected {outcome.freed} for {op}"
        assert result["status"] == expect_status, \
            f"status {result['status']:#x}, expected {expect_status:#x} for {op}"
        self.expect_events.extend(outcome.events)
        if op["kind"] == OP_START:
            self.single_ids.update(id(event) for event in outcome.events)
        if fenced and op["kind"] == OP_START:
            # the entry goes to memory, RESERVED with the START's generation
            entries = [Entry() for _ in range(self.geo.d)]
            entries[op["offset"]] = Entry(op["deadline"], op["gen"], op["owner"], ENT_RESERVED,
                                          op["tag"])
            self.wb_expect.setdefault(op["block"], []).append(({op["offset"]}, entries, None))
            self.start_writes.append((op["block"], op["offset"], op["gen"]))
        else:
            self.dirty.setdefault(op["block"], set()).update(outcome.written)
        if outcome.update is not None:
            self.expect_updates.append(outcome.update)
        if outcome.count is None:
            assert int(dut.count_valid.value) == 0, "count notice without a change"
        else:
            assert int(dut.count_valid.value) == 1, "missing count notice"
            count = geo.count.unpack(int(dut.count.value))
            assert (count["block"], count["dec"], count["amount"]) == \
                (op["block"],) + outcome.count, f"count notice {count}, expected {outcome.count}"
            assert int(dut.line_valid.value) == 1, "missing line notice"
        if outcome.fence is None:
            assert int(dut.fence_valid.value) == 0 or \
                self.geo.fence.unpack(int(dut.fence.value))["fenced"] == 1, \
                "unfence notice without a fence clear"
        self.outcomes[id(op)] = outcome
        return (op, outcome)

    def on_fence(self, notice, outcome):
        """A fence of a failed fill or writeback, or the unfence of a clear."""
        dut = self.dut
        block = notice["block"]
        if notice["fenced"] == 0:
            assert outcome is not None and outcome[0]["block"] == block \
                and outcome[1].fence is not None, f"unfence notice of block {block}"
            assert (0, notice["free_count"]) == outcome[1].fence, \
                f"unfence notice {notice}, expected {outcome[1].fence}"
            assert int(dut.err_valid.value) == 0, "error report with an unfence"
            self.fences.append(("clear", self.cycle, block))
            return
        assert notice["free_count"] == 0, "fence notice with a free count"
        assert int(dut.err_valid.value) == 1, "fence without its error report"
        err = self.geo.err.unpack(int(dut.err.value))
        assert err["addr"] == self.block_address(block), f"error address {err['addr']:#x}"
        assert err["owner_known"] == 0, "error report names an owner"
        self.errors_seen.append((err["kind"], block))
        row = None
        if err["kind"] == ERR_FILL:
            assert block in self.fill_errors, f"fill error reported for block {block}"
        else:
            assert err["kind"] == ERR_WRITEBACK, f"error kind {err['kind']}"
            assert block in self.wb_errors, f"writeback error reported for block {block}"
            assert self.failed_rows.get(block), f"writeback error of block {block} without a failed write"
            row = self.failed_rows[block].popleft()
        update, events = self.model.fence(block, self.now, row)
        self.expect_updates.append(update)
        self.expect_events.extend(events)
        self.fences.append(("fence", self.cycle, block))

    def on_line(self, notice, outcome):
        line, block = notice["line"], notice["block"]
        set_index = block % (self.geo.cache_blocks // 4)
        assert line // 4 == set_index, "line outside the block's set"
        if notice["resident"] == 0:
            assert self.resident.get(line) == block, f"evicting {block} from line {line}"
            del self.resident[line]
            self.log.append(("evict", self.cycle, block))
            written = self.dirty.pop(block, set())
            if written:
                entries = [entry.copy() for entry in self.model.entries(block)]
                self.wb_expect.setdefault(block, []).append((written, entries, entries))
                self.evicted_rows[block] = entries
            return
        if outcome is not None and outcome[0]["block"] == block:
            assert self.resident.get(line) == block, "change notice for a line not resident"
            assert notice["free_count"] == outcome[1].free_count, "free count after a change"
            return
        assert line not in self.resident, f"install on occupied line {line}"
        assert block not in self.resident.values(), f"block {block} resident twice"
        self.resident[line] = block
        expect = 0 if block in self.model.fenced else self.model.free_count(block)
        assert notice["free_count"] == expect, "free count at install"
        self.dirty[block] = set()
        self.log.append(("install", self.cycle, block))

    # ------------------------------------------------------------------------
    # Waiting
    # ------------------------------------------------------------------------

    async def wait_until(self, condition, limit):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if condition():
                return
        raise CheckError(f"timed out after {limit} cycles")

    def idle(self):
        return (not self.pending and self.current is None and not self.inflight
                and not self.parked and not self.mem_ar and not self.mem_aw and not self.mem_w
                and not self.r_queue and not self.b_queue and not self.expect_updates
                and not self.expect_events and not self.expect_w
                and int(self.dut.ar_valid.value) == 0
                and int(self.dut.aw_valid.value) == 0 and int(self.dut.w_valid.value) == 0
                and int(self.dut.event_valid.value) == 0 and not self.prefetches
                and self.prefetch_current is None)

    async def drain(self, limit=20000):
        await self.wait_until(lambda: self.idle() or self.errors, limit)
        for _ in range(20):
            await RisingEdge(self.dut.clk)
        await ReadOnly()
        self.check()

    def check(self):
        if self.errors:
            raise CheckError("\n".join(self.errors[:10]))

    def check_memory(self, blocks):
        """Blocks that are not resident must hold the model's contents."""
        resident = set(self.resident.values())
        for block in blocks:
            if block in resident or block in self.model.fenced:
                continue
            actual = self.memory_entries(block)
            expect = self.model.entries(block)
            for offset in range(self.geo.d):
                if not actual[offset].same_as(expect[offset]):
                    raise CheckError(f"block {block} entry {offset}: memory {actual[offset]}, "
                                     f"model {expect[offset]}")

    def events(self, kind):
        return [item for item in self.log if item[0] == kind]

