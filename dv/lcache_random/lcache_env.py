# ============================================================================
# lcache_env.py
# Window driver, memory shim and scoreboard around the leaf cache
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db
from cocotbext.axi.sparse_memory import SparseMemory
from pyuvm import uvm_env

from lcache_ref import (INVALID, ARMED, ERR_FILL, ERR_WRITEBACK, EV_LOST, FREE, GEN_MASK, OP_EXPIRE,
                        OP_FENCE_CLEAR, OP_HARVEST, OP_NAMES, OP_REBUILD, OP_RESTART, OP_START,
                        OP_STOP, OP_SWEEP, RES_DONE, RES_PARKED, RES_RETRY, RESERVED, ST_FENCED,
                        ST_OK, UNWRITTEN, CacheGeometry, LeafRef, entry_agrees, entry_fields,
                        entry_word)

# Kinds with result coverage; sweeps and fence clears have cases of their own
COVERED_KINDS = OP_NAMES[:5]

LEAF_BASE = 0x12_3400_0000
NOW = 0x8000_0100
MATCH_LIMIT = 400
PROGRESS_LIMIT = 6000
COMMAND_MSHRS = 14

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------


@CoverPoint("lcache.kind", xf=lambda kind, result, replay: kind, bins=COVERED_KINDS)
@CoverPoint("lcache.result", xf=lambda kind, result, replay: result, bins=[0, 1, 2])
@CoverCross("lcache.kind_x_result", items=["lcache.kind", "lcache.result"])
@CoverPoint("lcache.replay", xf=lambda kind, result, replay: (replay, result),
            bins=[(1, RES_DONE)])
def sample_result(kind, result, replay):
    pass


@CoverPoint("lcache.cases", xf=lambda name: name,
            bins=["writeback_dirty", "evict_clean", "fill_waits_writeback", "mshrs_full",
                  "expire_on_held_mshr", "room_low", "event_stall", "status_stale",
                  "status_not_owner", "status_ok", "reset", "fence_fill", "fence_writeback",
                  "status_fenced", "lost_event", "unfence", "sweep_freed", "back_to_back", "expire_hidden"])
def sample_case(name):
    pass


def coverage_holes(ignore=()):
    holes = []
    for name in ["lcache.kind_x_result", "lcache.replay", "lcache.cases"]:
        item = coverage_db[name]
        missing = [b for b, hits in item.detailed_coverage.items()
                   if hits < 1 and b not in ignore]
        if missing:
            holes.append(f"{name}: {missing}")
    return holes


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class LcacheBench:
    """Plays the window, the last level, the allocator, the event queue and
    the memory master around utm_lcache. Handshakes are read at the rising
    edge and inputs are driven right after it."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.g = CacheGeometry(dut)
        self.rng = random.Random(seed)
        self.memory = SparseMemory(1 << 40)
        self.cycle = 0
        self.limit = 0
        self.hot = sorted({self.rng.randrange(self.g.blocks)
                           for _ in range(max(6, 2 * self.g.cache_blocks))})
        self.set_knobs()
        self._clear()

    def set_knobs(self, **changes):
        base = {
            "read_latency": (10, 300),
            "write_latency": (10, 300),
            "ar_ready": 0.8,
            "aw_ready": 0.8,
            "w_ready": 0.8,
            "event_ready": 0.7,
            "drain": 0.3,
            "buffer": 2 * self.g.d,
            "issue": 0.7,
            "overlap": 1,
            "offer_delay": 0,
        }
        base.update(changes)
        self.knobs = base

    def _clear(self):
        self.ref = LeafRef(self.g, NOW)
        for slot in list(self._memory_slots()):
            self.ref.words[slot] = self._read_entry(slot)
        self.queues = {}
        self.clears_waiting = deque()
        self.offer = None
        self.offer_from = 0
        self.offer_driven = False
        self.inflight = deque()
        self.win_free = list(range(64))
        self.expect = {"update": deque(), "event": deque(), "count": deque()}
        self.seen = {"update": deque(), "event": deque(), "count": deque()}
        self.harvests = deque()
        self.pending_harvest = deque()
        self.claimed = set()
        self.history = {}
        self.written = set()
        self.reads = []
        self.r_beats = deque()
        self.writes = deque()
        self.w_beats = deque()
        self.b_pending = []
        self.writing = {}
        self.ar_ready = self.aw_ready = self.w_ready = 0
        self.event_ready = 0
        self.room = 1
        self.room_waits = 0
        self.buffer = 0
        self.dirty = {}
        self.lines = {}
        self.evictions = []
        self.installs = []
        self.notices = []
        self.read_log = []
        self.held = set()
        self.held_writes = set()
        self.fills_sent = []
        self.read_errors = set()
        self.write_errors = set()
        self.evicted_rows = {}
        self.fences = []
        self.unfence = deque()
        self.fence_entry = None
        self.error_beats = {}
        self.error_sent = set()
        self.prefetch_offer = None
        # the deadline a prefetch was listed for, a later group by default
        self.prefetch_deadline = NOW + 4096
        self.group = None
        self.last_progress = self.cycle
        self.trace = deque(maxlen=40)
        self.gate_id = 0
        self.hidden = {}
        self.level = {}

    # ------------------------------------------------------------------------
    # Memory
    # ------------------------------------------------------------------------

    def block_address(self, block):
        return LEAF_BASE + block * 8 * self.g.d

    def _memory_slots(self):
        return getattr(self, "planted", [])

    def _read_entry(self, slot):
        return int.from_bytes(self.memory.read(LEAF_BASE + slot * 8, 8), "little")

    def plant(self, armed=0.4, unwritten=0.1):
        """Random leaf contents in the hot blocks: ARMED timers with close
        deadlines (ties included), FREE entries with old generations, and
        never-written entries."""
        rng = self.rng
        self.planted = []
        for block in self.hot:
            for offset in range(self.g.d):
                slot = block * self.g.d + offset
                roll = rng.random()
                gen = rng.randrange(1, 4096)
                if roll < armed:
                    word = entry_word(ARMED, gen, rng.randrange(4),
                                      (NOW + rng.choice([-5, 0, 3, 3, 40, 1000])) & 0xFFFFFFFF,
                                      rng.randrange(4096))
                elif roll < armed + unwritten:
                    word = entry_word(UNWRITTEN, gen)
                else:
                    word = entry_word(FREE, gen)
                self.memory.write(LEAF_BASE + slot * 8, word.to_bytes(8, "little"))
                self.planted.append(slot)
                self.ref.words[slot] = word

    # ------------------------------------------------------------------------
    # Start and reset
    # ------------------------------------------------------------------------

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        dut = self.dut
        dut.now.value = NOW
        dut.cfg.value = self.g.cfg.pack(enable=1, prescaler=0, leaf_base=LEAF_BASE)
        self._drive_idle()
        await self.reset(3)

    def _drive_idle(self):
        dut = self.dut
        for name in ("order_lcache_op_valid", "evq_lcache_event_ready", "evq_lcache_room",
                     "root_lcache_prefetch_valid", "axim_lcache_ar_ready",
                     "csr_order_fence_valid", "order_csr_fence_ready", "csr_order_fence",
                     "axim_lcache_r_valid", "axim_lcache_aw_ready", "axim_lcache_w_ready",
                     "axim_lcache_b_valid", "order_lcache_op", "root_lcache_prefetch_block",
                     "root_lcache_prefetch_deadline", "root_lcache_group_valid",
                     "root_lcache_group_deadline", "axim_lcache_r", "axim_lcache_b"):
            getattr(dut, name).value = 0

    async def reset(self, cycles):
        busy = bool(self.inflight or self.reads or self.writes or self.b_pending)
        dut = self.dut
        dut.rst_n.value = 0
        self._drive_idle()
        for count in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            if count:
                for name in ("lcache_order_result_valid", "lcache_order_fill_valid",
                             "lcache_level_upd_valid", "lcache_alloc_harvest_valid",
                             "lcache_alloc_count_valid", "lcache_evq_event_valid",
                             "lcache_axim_ar_valid", "lcache_axim_aw_valid",
                             "lcache_axim_w_valid"):
                    assert not int(getattr(dut, name).value), f"{name} high in reset"
        # memory keeps what was written, and the cache starts cold
        self._clear()
        dut.rst_n.value = 1
        if busy:
            sample_case("reset")
        # the fence bits are cleared by a walk of 64 blocks a cycle
        for _ in range(self.g.blocks // 64 + 40):
            await RisingEdge(dut.clk)
            self.cycle += 1
            if int(dut.init_done.value):
                break
        else:
            raise AssertionError("init_done did not rise after reset")
        self._drive()

    # ------------------------------------------------------------------------
    # Window side: per-block order and the issue rule
    # ------------------------------------------------------------------------

    def add(self, kind, block, **fields):
        op = {"kind": kind, "block": block, "offset": 0, "gen": 0, "owner": 0,
              "deadline": 0, "tag": 0, "gate": 0, "gate_id": 0, "replay": 0}
        op.update(fields)
        if kind in (OP_START, OP_RESTART):
            op["gate"] = 1
            op["gate_id"] = self.gate_id
            self.gate_id = (self.gate_id + 1) % 64
        op["state"] = "waiting"
        op["results"] = []
        # the window has one FENCE_CLEAR entry, and a further write of the
        # register waits until the clear in the window has left it
        if kind == OP_FENCE_CLEAR and (self.clears_waiting or self._clear_in_window()):
            self.clears_waiting.append(op)
        else:
            self.queues.setdefault(block, []).append(op)
        return op

    def _clear_in_window(self):
        return any(op["kind"] == OP_FENCE_CLEAR for queue in self.queues.values() for op in queue)

    def random_op(self, block=None, extended=False):
        """One operation of a random kind. With extended, sweeps, rebuilds
        and fence clears are drawn too."""
        rng = self.rng
        g = self.g
        block = rng.choice(self.hot) if block is None else block
        offset = rng.randrange(g.d)
        slot = block * g.d + offset
        state, gen, owner, deadline, _ = entry_fields(self.ref.word(slot))
        if extended:
            roll = rng.random()
            if roll < 0.06:
                return self.add(OP_SWEEP, block, owner=rng.randrange(4))
            if roll < 0.10:
                return self.add(OP_REBUILD, block)
            if roll < 0.14:
                return self.add(OP_FENCE_CLEAR, block)
        # a START takes a slot that the allocator would have dropped at a fence
        clearing = any(op["kind"] == OP_FENCE_CLEAR and op["block"] == block
                       for op in self.queues.get(block, []) + list(self.clears_waiting))
        unsafe = block in self.ref.fenced or block in self.read_errors or clearing
        roll = rng.random()
        if roll < 0.12:
            armed = [entry_fields(self.ref.word(s))[3] for s in range(block * g.d, (block + 1) * g.d)
                     if entry_fields(self.ref.word(s))[0] == ARMED]
            return self.add(OP_EXPIRE, block,
                            deadline=rng.choice(armed) if armed and rng.random() < 0.8
                            else NOW + 7)
        if roll < 0.22:
            return self.add(OP_HARVEST, block)
        if roll < 0.35 and state == RESERVED and slot not in self.claimed and not unsafe:
            self.claimed.add(slot)
            return self.add(OP_START, block, offset=offset, gen=(gen + 1) & GEN_MASK,
                            owner=rng.randrange(4),
                            deadline=(NOW + rng.choice([0, 3, 50, -2])) & 0xFFFFFFFF,
                            tag=rng.randrange(4096))
        kind = OP_STOP if rng.random() < 0.45 else OP_RESTART
        if rng.random() < 0.15:
            gen = (gen + 1) & GEN_MASK
        if rng.random() < 0.15:
            owner = (owner + 1) % 64
        return self.add(kind, block, offset=offset, gen=gen, owner=owner,
                        deadline=(NOW + rng.choice([-5, 0, 3, 40, 2000])) & 0xFFFFFFFF)

    def _eligible(self):
        """The next operation of each block under the window's issue rules.
        A block's operations go in window order and may follow older ones
        that have no result yet. Nothing passes a parked operation, the
        replays of a fill go first, and a retried operation goes again only
        once every operation issued after it has its result."""
        choices = []
        for queue in self.queues.values():
            for index, op in enumerate(queue):
                state = op["state"]
                if state in ("inflight", "offered"):
                    continue
                if state == "retry" and any(other["state"] in ("inflight", "offered")
                                            for other in queue[index + 1:]):
                    break
                if state in ("waiting", "retry", "notified") and (
                        "win" in op or self.win_free):
                    if state == "waiting" and not self.knobs["overlap"] and index:
                        break
                    choices.append(op)
                break
        return choices

    def _issue_allowed(self, op):
        """Window order of the block as the window commits to an operation.
        The leaf cache may take it later, after an older one has parked or
        been retried."""
        queue = self.queues[op["block"]]
        older = queue[:queue.index(op)]
        assert all(other["state"] in ("inflight", "offered") for other in older), \
            f"{self._text(op)} issued behind " + ", ".join(
                f"{self._text(other)} {other['state']}" for other in older
                if other["state"] != "inflight")
        if op["state"] == "retry":
            later = queue[queue.index(op) + 1:]
            assert not any(other["state"] in ("inflight", "offered") for other in later), \
                f"{self._text(op)} reissued before the operations issued after it returned"
        if older:
            sample_case("back_to_back")

    def _next_offer(self):
        if self.offer is not None or self.rng.random() > self.knobs["issue"]:
            return
        # blocks in any order, which the leaf cache must accept
        choices = self._eligible()
        if choices:
            op = self.rng.choice(choices)
            # a retried replay keeps its flag, as in the window
            op["replay"] = int(op["state"] == "notified" or (op["state"] == "retry" and op["replay"]))
            if "win" not in op:
                op["win"] = self.win_free.pop(self.rng.randrange(len(self.win_free)))
            self._issue_allowed(op)
            op["state"] = "offered"
            self.offer = op
            # a window with a deeper issue path hands its choice over later
            self.offer_from = self.cycle + self.knobs["offer_delay"]

    # ------------------------------------------------------------------------
    # Cycle
    # ------------------------------------------------------------------------

    async def step(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        assert self.limit == 0 or self.cycle < self.limit, f"watchdog: {self.cycle} cycles"
        busy = self.inflight or any(self.queues.values())
        assert not busy or self.cycle - self.last_progress < PROGRESS_LIMIT, \
            f"cycle {self.cycle}: no result for {PROGRESS_LIMIT} cycles, in flight " \
            f"{[self._text(op) for op in list(self.inflight)[:4]]}"
        try:
            self._sample()
            self._match()
            self._drive()
        except AssertionError:
            self.dut._log.error("last events:\n  " + "\n  ".join(self.trace))
            raise

    def note(self, text):
        self.trace.append(f"{self.cycle}: {text}")

    def _text(self, op):
        return f"{OP_NAMES[op['kind']]} block {op['block']} offset {op['offset']} " \
               f"win {op.get('win')} replay {op['replay']}"

    def _value(self, name, struct=None):
        signal = getattr(self.dut, name)
        assert signal.value.is_resolvable, f"cycle {self.cycle}: {name} has X or Z"
        value = int(signal.value)
        return struct.unpack(value) if struct else value

    def _sample(self):
        dut = self.dut
        g = self.g

        # operation taken
        if self.offer is not None and self.offer_driven and int(dut.lcache_order_op_ready.value):
            op = self.offer
            self.offer = None
            if op["kind"] == OP_EXPIRE and not self.room:
                raise AssertionError("EXPIRE taken while evq_lcache_room was low")
            op["state"] = "inflight"
            op.setdefault("issued", []).append(self.cycle)
            self.inflight.append(op)
            self.note(f"issue {self._text(op)}")

        # result of the oldest operation in flight
        if int(dut.lcache_order_result_valid.value):
            self._result(self._value("lcache_order_result", g.result))
        if int(dut.lcache_order_fill_valid.value):
            self._fill(self._value("lcache_order_fill", g.fill)["block"])

        # outputs checked against the model in order
        if int(dut.lcache_level_upd_valid.value):
            self.seen["update"].append((self.cycle, self._value("lcache_level_upd", g.update)))
        if int(dut.lcache_alloc_count_valid.value):
            self.seen["count"].append((self.cycle, self._value("lcache_alloc_count", g.count)))
        if int(dut.lcache_alloc_line_valid.value):
            self._line(self._value("lcache_alloc_line", g.line))
        if (self.prefetch_offer is not None and int(dut.root_lcache_prefetch_valid.value)
                and int(dut.lcache_root_prefetch_ready.value)):
            self.note(f"prefetch block {self.prefetch_offer} taken")
            self.prefetch_offer = None
        if int(dut.lcache_alloc_harvest_valid.value):
            self.harvests.append(self._value("lcache_alloc_harvest", g.harvest))
        if int(dut.lcache_alloc_fence_valid.value):
            self._fence(self._value("lcache_alloc_fence", g.fence))
        else:
            assert not int(dut.lcache_csr_err_valid.value), "error report without a fence"
        if int(dut.lcache_evq_event_valid.value) and self.event_ready:
            event = self._value("lcache_evq_event", g.event)
            if event["status"] == EV_LOST:
                sample_case("lost_event")
            self.seen["event"].append((self.cycle, event))
            self.buffer += 1
            assert self.buffer <= self.knobs["buffer"], "event buffer overrun"

        self._memory_sample()

    def _result(self, result):
        self.last_progress = self.cycle
        assert self.inflight, f"cycle {self.cycle}: result {result} with nothing in flight"
        op = self.inflight.popleft()
        assert result["win"] == op["win"], \
            f"result for window entry {result['win']}, oldest in flight is {self._text(op)}"
        kind = result["result"]
        op["results"].append(kind)
        self.note(f"result {kind} status {result['status']:#x} for {self._text(op)}")
        if op["kind"] < len(COVERED_KINDS):
            sample_result(OP_NAMES[op["kind"]], kind, op["replay"])
        assert kind in (RES_DONE, RES_PARKED, RES_RETRY), f"result code {kind}"
        if op["replay"] and op["kind"] != OP_FENCE_CLEAR:
            assert kind == RES_DONE, f"replay of {self._text(op)} answered {kind}"
        self._sample_mshrs(op, kind)
        if kind == RES_PARKED:
            op["state"] = "parked"
            # a new miss of a clear is its own refill
            op.pop("refill_failed", None)
            if op["kind"] == OP_EXPIRE:
                self.expect["update"].append(self.ref.hide(op["block"]))
                self.hidden[op["block"]] = self.hidden.get(op["block"], 0) + 1
                sample_case("expire_hidden")
            return
        if kind == RES_RETRY:
            op["state"] = "retry"
            return
        queue = self.queues[op["block"]]
        if queue[0] is not op:
            # only completions of a fenced block may pass each other
            older = queue[:queue.index(op)]
            assert result["status"] == ST_FENCED and op["block"] in self.ref.fenced \
                and not any(other["kind"] == OP_FENCE_CLEAR for other in older), \
                f"{self._text(op)} completed before older " + ", ".join(
                    self._text(other) for other in older)
        queue.remove(op)
        self.win_free.append(op["win"])
        if op["kind"] == OP_FENCE_CLEAR and self.clears_waiting:
            clear = self.clears_waiting.popleft()
            self.queues.setdefault(clear["block"], []).append(clear)
        if op.get("void"):
            # a fence set after the clear's handshake survives it
            assert result["status"] == ST_OK, f"{self._text(op)}: {result['status']:#x}"
            assert op["block"] in self.ref.fenced, f"{self._text(op)}: block not fenced"
            op["status"] = ST_OK
            return
        if op["kind"] == OP_FENCE_CLEAR and op["block"] in self.ref.fenced \
                and op.get("refill_failed"):
            # the refill failed again and fenced the block once more
            assert result["status"] == ST_FENCED, f"{self._text(op)}: {result['status']:#x}"
            op["status"] = ST_FENCED
            return
        if op["block"] in self.ref.fenced and op["kind"] != OP_FENCE_CLEAR:
            assert result["status"] == ST_FENCED, \
                f"{self._text(op)} of a fenced block: status {result['status']:#x}"
        if op["kind"] == OP_HARVEST:
            op["status"] = result["status"]
            self.pending_harvest.append(op)
            return
        status, events, delta, update = self.ref.execute(op)
        self.history.setdefault(op["block"], []).append(
            f"{self.cycle}: {self._text(op)} gen {op['gen']} deadline {op['deadline']:#x} "
            f"-> {status:#x}, {len(events)} events")
        if op["kind"] == OP_SWEEP:
            assert result["freed"] == self.ref.freed, \
                f"{self._text(op)}: freed {result['freed']}, expected {self.ref.freed}"
            if result["freed"]:
                sample_case("sweep_freed")
        else:
            assert result["freed"] == 0, f"{self._text(op)}: freed {result['freed']}"
        if self.ref.unfenced is not None:
            self.unfence.append(self.ref.unfenced)
        assert result["status"] == status, \
            f"{self._text(op)}: status {result['status']:#x}, expected {status:#x}"
        if op["kind"] in (OP_STOP, OP_RESTART) or status == ST_FENCED:
            sample_case({0: "status_ok", 6: "status_stale", 7: "status_not_owner",
                         9: "status_fenced"}[status])
        op["status"] = status
        self._expect(op, events, delta, update)

    def _expect(self, op, events, delta, update, dec=0):
        # entries written: a failed STOP or RESTART writes nothing
        slots = set(self.ref.written) if op["kind"] != OP_HARVEST else set()
        for event in events:
            self.expect["event"].append(event)
            slots.add(event["handle"] & 0xFFFFF)
        if delta:
            self.expect["count"].append({"block": op["block"], "dec": dec, "amount": delta})
        if update is not None:
            self.expect["update"].append(update)
        self.dirty.setdefault(op["block"], set()).update(slots)

    def _fence(self, notice):
        """A failed fill or writeback fenced a block."""
        dut = self.dut
        block = notice["block"]
        if not notice["fenced"]:
            assert self.unfence and self.unfence[0] == (block, notice["free_count"]), \
                f"unfence notice {notice}, expected {list(self.unfence)[:1]}"
            self.unfence.popleft()
            self.fences.append((self.cycle, 0, block))
            sample_case("unfence")
            assert not int(dut.lcache_csr_err_valid.value), "error report with an unfence"
            return
        assert notice["free_count"] == 0, f"fence notice {notice}"
        assert int(dut.lcache_csr_err_valid.value), "fence without its error report"
        err = self._value("lcache_csr_err", self.g.err)
        assert err["addr"] == self.block_address(block) and not err["owner_known"], \
            f"error report {err} for block {block}"
        row = None
        if err["kind"] == ERR_FILL:
            assert block in self.read_errors or block in self.error_sent, \
                f"fill error reported for block {block}"
            self.error_sent.discard(block)
            sample_case("fence_fill")
        else:
            assert err["kind"] == ERR_WRITEBACK and block in self.write_errors, \
                f"error report {err} for block {block}"
            row = self.evicted_rows[block]
            sample_case("fence_writeback")
        update, events = self.ref.fence(block, row)
        self.expect["update"].append(update)
        self.expect["event"].extend(events)
        self.fences.append((self.cycle, err["kind"], block))
        self.note(f"fence block {block} kind {err['kind']}, {len(events)} LOST")

    def _refill_failed(self, block):
        """An error beat of a block fails the fill that its parked fence
        clears wait on. The memory's answer decides, not the error set at
        the clear's result, because a read answered before the set changed
        still fails."""
        for op in self.queues.get(block, []):
            if op["kind"] == OP_FENCE_CLEAR and op["results"][-1:] == [RES_PARKED]:
                op["refill_failed"] = True

    def _sample_mshrs(self, op, kind):
        # 14 parked commands hold every MSHR that commands may open
        parked = sum(1 for queue in self.queues.values() for other in queue
                     if other["state"] == "parked" and other["kind"] != OP_EXPIRE)
        if parked < COMMAND_MSHRS:
            return
        if op["kind"] != OP_EXPIRE and kind == RES_RETRY:
            sample_case("mshrs_full")
        if op["kind"] == OP_EXPIRE and kind == RES_PARKED:
            sample_case("expire_on_held_mshr")

    def _fill(self, block):
        self.note(f"fill notice block {block}")
        self.notices.append((self.cycle, block))
        parked = [op for op in self.queues.get(block, []) if op["state"] == "parked"]
        assert parked, f"fill notice of block {block} with nothing parked"
        for op in parked:
            op["state"] = "notified"

    def _line(self, notice):
        """Residency from the line notices. A line that takes another block
        evicts the one it held."""
        line, block = notice["line"], notice["block"]
        held = self.lines.get(line)
        if held is not None and (held != block or not notice["resident"]):
            self._evicted(held)
        if notice["resident"]:
            if held != block:
                self.installs.append((self.cycle, line, block))
                self.note(f"install block {block} line {line}")
            self.lines[line] = block
        else:
            self.lines.pop(line, None)

    def _evicted(self, block):
        self.evictions.append((self.cycle, block))
        self.evicted_rows[block] = [self.ref.word(slot) for slot in
                                    range(block * self.g.d, (block + 1) * self.g.d)]
        self.note(f"evict block {block}")
        if not self.dirty.get(block):
            sample_case("evict_clean")

    def resident(self):
        return set(self.lines.values())

    def _match(self):
        """Pair observed outputs with the model's, in order."""
        while self.pending_harvest and self.harvests:
            op = self.pending_harvest.popleft()
            notice = self.harvests.popleft()
            assert notice["block"] == op["block"], \
                f"harvest notice of block {notice['block']}, expected {op['block']}"
            reported = [(notice[f"offset{k}"], notice[f"gen{k}"]) for k in range(4)
                        if (notice["valid"] >> k) & 1]
            self.dirty.setdefault(op["block"], set()).update(
                op["block"] * self.g.d + offset for offset, _ in reported)
            taken, update = self.ref.harvest(op, reported)
            self._expect(op, [], taken, update, dec=1)
        for kind in ("update", "event", "count"):
            seen, expect = self.seen[kind], self.expect[kind]
            while seen and expect:
                cycle, got = seen[0]
                if kind == "event":
                    # LOST events lie outside the deadline order and may pass
                    # EXPIRED ones
                    same = [item for item in expect if item["status"] == got["status"]]
                    if not same:
                        break
                    want = same[0]
                    expect.remove(want)
                else:
                    want = expect.popleft()
                seen.popleft()
                for name, value in want.items():
                    if kind == "update" and name in ("deadline", "slot") and not want["valid"]:
                        continue
                    if kind == "update" and not want["upd"] and name in ("node", "valid"):
                        continue
                    assert got[name] == value, \
                        f"cycle {cycle}: {kind} {got}, expected {want}"
                if kind == "update" and got["upd"]:
                    self.level[got["node"]] = (got["valid"], got["deadline"], got["slot"]) \
                        if got["valid"] else INVALID
            if seen:
                assert self.cycle - seen[0][0] < MATCH_LIMIT, \
                    f"cycle {seen[0][0]}: {kind} {seen[0][1]} not expected by the model"
        assert len(self.harvests) < 4, "harvest notices without an executed HARVEST"

    # ------------------------------------------------------------------------
    # Memory shim
    # ------------------------------------------------------------------------

    def _memory_sample(self):
        dut = self.dut
        g = self.g
        if self.ar_ready and int(dut.lcache_axim_ar_valid.value):
            ar = self._value("lcache_axim_ar", g.addr)
            self._accept_read(ar)
        if self.aw_ready and int(dut.lcache_axim_aw_valid.value):
            aw = self._value("lcache_axim_aw", g.addr)
            block = self._check_burst(aw, "write")
            self.writes.append((aw, block, []))
            self.writing[block] = self.writing.get(block, 0) + 1
        if self.w_ready and int(dut.lcache_axim_w_valid.value):
            self.w_beats.append(self._value("lcache_axim_w", g.wbeat))
        while self.writes and self.w_beats:
            aw, block, beats = self.writes[0]
            beats.append(self.w_beats.popleft())
            if len(beats) == aw["len"] + 1:
                self.writes.popleft()
                self._complete_write(aw, block, beats)

    def _check_burst(self, burst, kind):
        g = self.g
        offset = burst["addr"] - LEAF_BASE
        assert offset % (8 * g.d) == 0 and 0 <= offset < g.blocks * 8 * g.d, \
            f"{kind} at {burst['addr']:#x} is no leaf block address"
        size = 5 if g.d == 4 else 6
        beats = max(1, 8 * g.d // 64)
        assert (burst["size"], burst["len"]) == (size, beats - 1), \
            f"{kind} burst size {burst['size']} len {burst['len']}"
        return offset // (8 * g.d)

    def _accept_read(self, ar):
        block = self._check_burst(ar, "read")
        assert not self.writing.get(block), \
            f"fill of block {block} issued while its writeback awaits the write response"
        if block in self.written:
            sample_case("fill_waits_writeback")
        low, high = self.knobs["read_latency"]
        self.reads.append((self.cycle + self.rng.randint(low, high), ar, block))
        self.read_log.append((self.cycle, block))
        self.note(f"read block {block} id {ar['id']}")

    def _complete_write(self, aw, block, beats):
        g = self.g
        base = self.block_address(block)
        dirty = self.dirty.get(block, set())
        assert dirty, f"writeback of block {block}, in which nothing was written"
        written = set()
        for index, beat in enumerate(beats):
            data = beat["data"].to_bytes(64, "little")
            lane_base = aw["addr"] % 64 if g.d == 4 else 0
            for entry in range(8 if g.d > 4 else 4):
                strobe = (beat["strb"] >> (8 * entry + lane_base)) & 0xFF
                if not strobe:
                    continue
                assert strobe == 0xFF, f"writeback of block {block}: partial entry strobes"
                offset = index * 8 + entry
                slot = block * g.d + offset
                assert slot in dirty, \
                    f"writeback of block {block} strobes entry {offset}, which no " \
                    f"operation wrote since the fill"
                chunk = data[8 * entry + lane_base:8 * entry + lane_base + 8]
                self.memory.write(base + offset * 8, chunk)
                written.add(slot)
        # entries of LOST STARTs whose own writes are still to come
        pending = dirty - written if block in self.ref.fenced else set()
        checked = [slot for slot in range(block * g.d, (block + 1) * g.d) if slot not in pending]
        if any(not entry_agrees(self._read_entry(slot), self.ref.word(slot)) for slot in checked):
            self.dut._log.error(f"operations on block {block}:\n  " +
                                "\n  ".join(self.history.get(block, [])[-12:]))
        for slot in checked:
            assert entry_agrees(self._read_entry(slot), self.ref.word(slot)), \
                f"after the writeback of block {block}, slot {slot} holds " \
                f"{self._read_entry(slot):#x}, expected {self.ref.word(slot):#x} " \
                f"(strobed {slot in written}, written since the fill {slot in dirty})"
        # a fenced block may have several LOST START entries in flight
        if block in self.ref.fenced:
            self.dirty[block] -= written
        else:
            self.dirty[block] = set()
        sample_case("writeback_dirty")
        self.written.add(block)
        low, high = self.knobs["write_latency"]
        self.b_pending.append((self.cycle + self.rng.randint(low, high), aw["id"], block))
        self.note(f"writeback block {block} id {aw['id']}, entries {len(written)}")

    # ------------------------------------------------------------------------
    # Drive the next cycle
    # ------------------------------------------------------------------------

    def _drive_group(self):
        """The root's decided group is outstanding while an EXPIRE is in the
        window, with that EXPIRE's deadline. The root ends one group before
        it decides the next, so a new deadline waits a cycle with none."""
        deadline = next((op["deadline"] for queue in self.queues.values() for op in queue
                         if op["kind"] == OP_EXPIRE), None)
        if self.group is not None and deadline != self.group:
            deadline = None
        self.group = deadline
        self.dut.root_lcache_group_valid.value = int(deadline is not None)
        if deadline is not None:
            self.dut.root_lcache_group_deadline.value = deadline & 0xFFFFFFFF

    def _drive(self):
        dut = self.dut
        g = self.g
        rng = self.rng
        k = self.knobs

        self._next_offer()
        self.offer_driven = self.offer is not None and self.cycle >= self.offer_from
        dut.order_lcache_op_valid.value = int(self.offer_driven)
        entry = self.fence_entry is not None and self.fence_entry[0] == self.cycle
        dut.csr_order_fence_valid.value = int(entry)
        dut.order_csr_fence_ready.value = int(entry)
        dut.csr_order_fence.value = self.fence_entry[1] if entry else 0
        if self.offer is not None:
            dut.order_lcache_op.value = g.op.pack(**self.offer)
        dut.root_lcache_prefetch_valid.value = int(self.prefetch_offer is not None)
        if self.prefetch_offer is not None:
            dut.root_lcache_prefetch_block.value = self.prefetch_offer
            dut.root_lcache_prefetch_deadline.value = self.prefetch_deadline & 0xFFFFFFFF
        self._drive_group()

        # event queue: a buffer that drains at random
        if self.buffer and rng.random() < k["drain"]:
            self.buffer -= 1
        self.event_ready = int(self.buffer < k["buffer"] and rng.random() < k["event_ready"])
        self.room = int(k["buffer"] - self.buffer >= g.d + int(self.event_ready))
        if not self.room and self.offer is not None and self.offer["kind"] == OP_EXPIRE:
            self.room_waits += 1
            sample_case("room_low")
        if not self.event_ready and int(dut.lcache_evq_event_valid.value):
            sample_case("event_stall")
        dut.evq_lcache_event_ready.value = self.event_ready
        dut.evq_lcache_room.value = self.room

        # memory: ready at random, responses out of order across IDs
        self.ar_ready = int(rng.random() < k["ar_ready"])
        self.aw_ready = int(rng.random() < k["aw_ready"])
        self.w_ready = int(rng.random() < k["w_ready"])
        dut.axim_lcache_ar_ready.value = self.ar_ready
        dut.axim_lcache_aw_ready.value = self.aw_ready
        dut.axim_lcache_w_ready.value = self.w_ready
        if not self.r_beats:
            due = [read for read in self.reads
                   if read[0] <= self.cycle and read[2] not in self.held]
            if due:
                read = rng.choice(due)
                self.reads.remove(read)
                _, ar, block = read
                data = self.memory.read(self.block_address(block), 8 * g.d)
                # a narrow beat (D = 4) sits on the lanes of its address
                lane = 8 * (ar["addr"] % 64) if g.d == 4 else 0
                for index in range(ar["len"] + 1):
                    chunk = data[64 * index:64 * index + 64]
                    self.r_beats.append({"id": ar["id"], "block": block,
                                         "data": int.from_bytes(chunk, "little") << lane,
                                         "resp": 2 if block in self.read_errors else 0,
                                         "last": int(index == ar["len"])})
        beat = self.r_beats.popleft() if self.r_beats else None
        if beat is not None:
            dut.axim_lcache_r.value = g.rbeat.pack(**beat)
            if beat["resp"]:
                self.error_beats.setdefault(beat["block"], self.cycle)
                self.error_sent.add(beat["block"])
                self._refill_failed(beat["block"])
            if beat["last"]:
                self.fills_sent.append((self.cycle + 1, beat["block"]))
        dut.axim_lcache_r_valid.value = int(beat is not None)
        due = [b for b in self.b_pending if b[0] <= self.cycle and b[2] not in self.held_writes]
        if due:
            response = rng.choice(due)
            self.b_pending.remove(response)
            _, wid, block = response
            self.writing[block] -= 1
            resp = 2 if block in self.write_errors else 0
            dut.axim_lcache_b.value = g.bresp.pack(id=wid, resp=resp)
        dut.axim_lcache_b_valid.value = int(bool(due))

    # ------------------------------------------------------------------------
    # Run and drain
    # ------------------------------------------------------------------------

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        assert condition(), f"cycle {self.cycle}: {what} not seen within {limit} cycles"

    async def settle(self, op, limit=2000):
        """Wait for the first result of an operation."""
        await self.wait_for(lambda: op["results"], limit, f"a result for {self._text(op)}")
        return op["results"][0]

    def hold(self, block):
        self.held.add(block)

    def release(self, block):
        """Answer the held reads of a block as soon as the read channel is free."""
        self.held.discard(block)
        self.reads = [(min(due, self.cycle), ar, each) if each == block else (due, ar, each)
                      for due, ar, each in self.reads]

    def release_writes(self, block):
        self.held_writes.discard(block)
        self.b_pending = [(min(due, self.cycle), wid, each) if each == block else (due, wid, each)
                          for due, wid, each in self.b_pending]

    def reads_of(self, block):
        return [cycle for cycle, each in self.read_log if each == block]

    def command(self, kind, block, offset=0, **fields):
        """A command on an entry of a planted block that succeeds when it
        runs in window order."""
        slot = block * self.g.d + offset
        _, gen, owner, _, _ = entry_fields(self.ref.word(slot))
        if kind == OP_START:
            return self.add(OP_START, block, offset=offset, gen=(gen + 1) & GEN_MASK,
                            owner=2, deadline=NOW + 50, tag=self.rng.randrange(4096), **fields)
        if kind in (OP_STOP, OP_RESTART):
            fields.setdefault("deadline", (NOW + self.rng.randrange(1, 5000)) & 0xFFFFFFFF)
            return self.add(kind, block, offset=offset, gen=gen, owner=owner, **fields)
        if kind == OP_EXPIRE:
            return self.add(OP_EXPIRE, block, deadline=NOW, **fields)
        return self.add(kind, block, **fields)

    def plant_for(self, kind, block):
        """Contents that give a command of this kind something to do."""
        d = self.g.d
        if kind == OP_START:
            self.plant_block(block, [RESERVED] + [FREE] * (d - 1))
        elif kind == OP_HARVEST:
            self.plant_block(block, [FREE] * d)
        else:
            self.plant_block(block, [ARMED] * d)

    def cold_blocks(self):
        return [block for block in range(self.g.blocks) if block not in self.hot]

    def plant_block(self, block, states, deadline=NOW, owner=1):
        """Leaf contents of one block that no operation has touched yet."""
        assert block not in self.ref.stored, f"block {block} already in use"
        for offset, state in enumerate(states):
            slot = block * self.g.d + offset
            gen = self.rng.randrange(1, 4096)
            due = deadline[offset] if isinstance(deadline, list) else deadline
            word = entry_word(state, gen, owner, due if state == ARMED else 0,
                              self.rng.randrange(4096) if state == ARMED else 0)
            self.memory.write(LEAF_BASE + slot * 8, word.to_bytes(8, "little"))
            self.ref.words[slot] = word
            self.planted.append(slot)

    async def drain(self, limit=30000):
        waited = 0
        while self.inflight or any(self.queues.values()) or self.clears_waiting \
                or self.offer is not None:
            await self.step()
            waited += 1
            assert waited < limit, "drain did not end: " + ", ".join(
                f"{self._text(op)} {op['state']}" for q in self.queues.values() for op in q)[:500]
        for _ in range(MATCH_LIMIT):
            await self.step()
        for kind in ("update", "event", "count"):
            assert not self.seen[kind], f"unexpected {kind}: {self.seen[kind][0]}"
            assert not self.expect[kind], f"missing {kind}: {self.expect[kind][0]}"
        assert not self.pending_harvest, "harvest notice missing"
        assert not self.harvests, "harvest notice without a HARVEST"
        self.check_level()

    def check_level(self):
        """At quiescence the last-level entry of every block equals the
        block's minimum, and a fenced block's entry is invalid."""
        for block, initial in self.ref.initial.items():
            entry = self.level.get(block, initial)
            want = INVALID if block in self.ref.fenced else self.ref.minimum(block)
            assert entry == want, \
                f"level entry of block {block} is {entry} at quiescence, block minimum {want}" \
                f" (hidden {self.hidden.get(block, 0)} times)"


class LcacheEnv(uvm_env):
    def build_phase(self):
        self.bench = LcacheBench(cocotb.top, int(cocotb.RANDOM_SEED))
