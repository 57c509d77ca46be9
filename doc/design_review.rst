=====================================
Uglich-TMU Design Review Record
=====================================

1 Method
========

The plan of the block was read by reviewers who had only the requirements and
the plan. Each worked concrete cases through it step by step (operations that
meet on the same state, full queues, errors and resets in mid-operation) and
recomputed its budgets. Only faults shown with a failing case are recorded.
Every fix below is part of the design that doc/interface.rst and
doc/units.rst describe.

2 Findings
==========

The table below lists every finding, its fix and the test or run that covers
it. Severity is one of hang, data corruption, order violation, target miss,
clock miss or minor.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A RESTART of a stale handle with a deadline earlier than the root is
       counted by the pop gate and completes STALE with no update, so the gate
       waits for it forever and expiry stops. A START ending FULL or FENCED and
       a merged RESTART do the same.
     - hang
     - Every gate entry is retired exactly once whatever its outcome. The leaf
       cache returns a gate marker for every executed START and RESTART, and
       the window retires inserts that never reach the leaf.
     - test-top-measure-races (FailedInserts), test-root_* (test_gate_retire)
   * - R2
     - Two STARTs one cycle apart descend the free-count tree, the second
       before the first's decrement is written, and both reserve the last free
       slot of a block.
     - data corruption
     - Slots come from a stash filled by HARVEST operations at the leaf. Free
       counts change only from leaf results, with back-to-back changes to a
       row forwarded.
     - test-alloc_* (test_last_free_slot), proofs in formal/
   * - R3
     - The lowest FREE entry of a resident block is taken by every START and
       freed by its STOP, so one slot's 12-bit generation wraps after about
       8,000 commands and a late stale STOP stops another timer.
     - data corruption
     - HARVEST searches from a pseudo-random offset and the descent rotates
       among children.
     - test-alloc_* (test_generation_and_spread), test-top-d4l2 (StaleAfterReuse)
   * - R4
     - At 95% fill about 20% of STARTs miss, so mean start latency is 2.5 to 4
       times the 10% figure.
     - target miss
     - A START completes from the stash with no leaf access, and harvests of
       resident blocks refill the stash.
     - test-top-measure-burst (FillAndBurst)
   * - R5
     - A RESTART merges into an older RESTART that waits behind a parked STOP
       while an EXPIRE of the block sits between them, so the timer is
       re-armed where window order would have fired it.
     - order violation
     - A RESTART merges only when the two are adjacent in their block's order.
     - test-order_* (test_restart_expire_restart), test-order_random_* (RestartMerging)
   * - R6
     - A fill served from the writeback buffer revives a stopped timer, and a
       failing writeback then delivers it as LOST, so the timer ends twice.
     - data corruption
     - No revival from the writeback buffer. A fill of a block waits for the
       write response of its outstanding writeback.
     - test-lcache_* (test_writeback_outstanding, test_writeback_outstanding_slverr)
   * - R7
     - LOST events of two failed writebacks cannot enter a full event buffer,
       and waiting in the write response path stalls the event writes behind
       them.
     - hang
     - Every write response is accepted at once. LOST events wait in their
       writeback entry or fence-clear operation.
     - test-axim_* (test_error_responses) for the response path. LOST events are not implemented in this release, so the full case has no test yet
   * - R8
     - A fenced block's timers return to the heap at fence clear with old
       deadlines, break the event order, and wrap their keys after 2^31 ticks.
     - order violation
     - Fence clear delivers every ARMED entry as a LOST event and never returns
       timers to the heap. A flush keeps only fenced timers in the owner's
       count and reports them.
     - not implemented in this release (fencing), no test yet
   * - R9
     - After an event write error the owner is disabled, but its undelivered
       events keep quota that no consumer-index write releases.
     - hang
     - A failed ring discards and counts its events and returns their quota. A
       flush resets the ring indices and releases unconsumed quota.
     - not implemented in this release (ring error handling), no test yet
   * - R10
     - In a 4-line cache a prefetched line is evicted after about 183 cycles,
       so over half of EXPIREs miss and about 1% of events are later than 2
       ticks.
     - target miss
     - Blocks due within one tick plus 256 cycles are prefetched and protected
       until their EXPIRE, at most two ways per set.
     - test-lcache_* (test_protect_limit, test_protect_release). The prefetch walk is not implemented in this release, so test-top-measure-perf (RandomHandles) measures without it
   * - R11
     - The first tree stage holds forward mux, merge mux, subtract of now, a
       compare and the winner mux, about 2.8 ns against 2.60 ns.
     - clock miss
     - The subtract of now has a stage of its own with the forward and merge
       muxes. The pop gate compares registered keys.
     - make synth (timing of the default build)
   * - R12
     - With 4 writeback entries and 200-cycle write responses, installs are
       limited to one per 51 cycles, about 10.7 M commands per second on
       misses.
     - target miss
     - 16 writeback entries.
     - test-top-measure-perf (RandomHandles), test-lcache_* (test_miss_throughput)
   * - R13
     - With quota equal to the ring size and indices modulo the ring size, a
       full ring looks empty and consumer-index writes release nothing.
     - minor
     - Indices count modulo twice the ring size.
     - test-evq_* (test_fill_to_quota), test-top-measure-directed (RingToQuota)
   * - R14
     - Back-to-back updates to one level row decide that the row minimum
       changed from a stale stored minimum, so the root keeps a stale value.
     - data corruption
     - Forwarding covers the stored row minimum as well as the entries.
     - test-level_* (test_same_row_back_to_back), test-level_random_* (BackToBackOneRow)
   * - R15
     - Only EXPIRE has held window entries. A burst of STARTs that find the
       stash empty fills all 62 shared entries, the HARVEST that would refill
       the stash cannot enter, and no STOP can enter either.
     - hang
     - One window entry is held for HARVEST and one for FENCE_CLEAR, which
       commands and sweep can never take.
     - test-order_* (test_window_full_of_starts), test-order_random_* (WindowFullOfStarts)
   * - R16
     - A fenced block keeps its FREE entries in the free-count tree. Once every
       other block is full, a START sees a nonzero root, waits for a slot that
       no harvest can deliver, and its gate entry stops expiry.
     - hang
     - A fenced block's FREE count is removed from the tree and added back,
       recounted, when its fence is cleared.
     - test-alloc_* (test_fenced_only_free_is_full), test-top-d4l2-faults (FullFenced)
   * - R17
     - A RESTART with an earlier deadline merges into an older RESTART and its
       gate entry is retired at once. The gate then holds only the later
       deadline, and another block's timer fires before the merged one.
     - order violation
     - The merged operation carries the younger RESTART's deadline and gate
       entry, and the older entry is retired.
     - test-order_* (test_restart_merge), test-order_random_* (RestartMerging)
   * - R18
     - A RESERVED slot in the stash belongs to a block that is fenced and then
       zeroed and cleared. A HARVEST reserves it again, so two STARTs get one
       slot. After a read error the slot stays RESERVED in memory for good.
     - data corruption
     - A fenced block's slots leave the stash. Fence clear turns every
       RESERVED entry of the block to FREE and recounts its free count.
     - test-top-measure-faults (FenceReserved, FenceClearCases), test-lcache_* (test_fence_clear), formal-alloc_fence
   * - R19
     - An owner flush resets the ring and releases quota while one of the
       owner's events is still in the event buffer. The event lands in the
       next function's new ring and its consumption releases quota that is no
       longer held.
     - data corruption
     - A flush drains or discards the owner's buffered events and waits for
       every response of its event and producer-index writes before it resets
       the indices and releases quota.
     - test-evq_* (test_flush, test_flush_behind_stall), test-top-measure-sweep (FlushExpiryRace, FlushUnderTraffic)
   * - R20
     - FENCE_CLEAR of block B is written while B is not fenced, and a START
       that took a slot of B enters behind it. B's writeback then fails and
       fences B. The clear refills and unfences B and turns the RESERVED slot
       FREE, so the START, already answered OK, has no timer, and software's
       required zeroing of B later wipes timers armed after the clear.
     - data corruption
     - A fence clear acts only on a fence that was set when it entered the
       window. The leaf cache records the block of the one fence clear in the
       window and voids it when a fence of that block is set later, so the
       START meets the fence and ends as a LOST event.
     - protocol model utm_message (case 6.5)
   * - R21
     - Under the first wording of the overlapped pops, block b is popped for T
       and a RESTART of duration 0 then writes a timer of deadline T into b.
       When the group's last marker returns, the root register shows b at T,
       but b is among the blocks popped for T and is never asked for again,
       so expiry stops.
     - hang
     - Every decision from the root register while no pop is outstanding
       starts a new group with an empty record, and the record filters only
       further EXPIREs of a group whose pops are outstanding. The root already
       decided so, and the unit rules now say it.
     - test-root_* (test_pops_of_one_deadline, test_many_blocks_of_one_deadline); no test writes a timer of T into a block after its EXPIRE
   * - R22
     - Two EXPIREs of one deadline are in the window. The first misses and
       parks, the second is offered and refused while the first counts as
       under way, and the first's replay can never be offered, so no leaf
       operation issues again.
     - hang
     - The block emitter is busy only until its item leaves the pipeline,
       also when that item is answered RES_PARKED or RES_RETRY, so a parked
       EXPIRE never holds back the next one.
     - test-top-measure-perf (RandomHandles at half load: overlapped pops with most EXPIREs missing), test-top-measure-prefetch
   * - R23
     - All 64 pop-gate entries are held by parked inserts. A START of duration
       0 accepted at now = T - 2 waits at ingress for a gate entry, the root
       decides T, and the START's event of deadline T - 2 is written after the
       events of T.
     - order violation
     - Ingress fixes an insert's deadline from ``now`` in the cycle in which
       it takes its gate entry, and fixes none while the gate is full, so no
       insert with a deadline is outside the gate. The root never waits on
       ingress, so saturated command traffic cannot hold back expiry.
     - test-ingress_p8_o64 (test_gate_full_deadline, and the bench's check
       of every gate and window deadline against ``now`` at the gate
       handshake), ingress assertions a_gate_hold and a_gate_deadline_kept
   * - R24
     - The specification judged a fence clear's fence when its write was
       answered, which can be many cycles after the clear entered the window,
       so a fence set in between had to be cleared and the case of R20
       returned.
     - data corruption
     - The fence is judged when the clear enters the window, before the
       write response.
     - test-lcache_* (test_fence_clear); the late fence itself is forced by no test
   * - R25
     - A fence clear enters the window two cycles after its block was fenced,
       before the allocator has dropped the block's stash slots, and a START
       takes one of them in that cycle. The clear turns the slot FREE and the
       START then writes a FREE slot, with no timer counted in the free
       counts.
     - data corruption
     - A START whose leaf write finds its slot no longer RESERVED writes
       nothing and is delivered as a LOST event.
     - cover property c_start_freed of the leaf-cache checker; no test forces the case
   * - E1
     - A first fix of R23 let the root decide no new group while ingress
       held an accepted START or RESTART without a gate entry. Under
       saturation ingress nearly always holds one, so expiry stops for as
       long as the load lasts.
     - hang
     - Ingress takes the gate entry in the cycle that fixes the deadline
       (R23), and the root never waits on ingress.
     - test-ingress_p8_o64 (test_gate_full_deadline); no top-level
       saturation test checks timeliness meanwhile
   * - E2
     - With groups serialized and at most two pops outstanding, 7 missing
       blocks per tick take longer than a tick, so the backlog grows.
       Overlapping groups would break the event order, because a hidden
       block's next minimum may lie between T and the next deadline.
     - target miss
     - Groups stay serialized. The root asks for every listed block of T at
       once, up to 8 pops outstanding, a parked EXPIRE hides its block, and
       the walk reads past hidden entries to prefetch the next deadline.
     - test-root_* (test_outstanding_limit, test_hidden_root_block,
       test_groups_serialized, test_prefetch_next_group), root assertions
       a_raise_room and a_group_serial, test-top-measure-perf at seed 1
