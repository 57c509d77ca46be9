=====================================
Uglich-TMU Design Review Record
=====================================

.. ============================================================================
.. design_review.rst
.. Review findings, fixes and the runs that cover them
.. ============================================================================

1 Method
========

The plan of the block was read by reviewers who had only the requirements and
the plan. Each worked concrete cases through it step by step (operations that
meet on the same state, full queues, errors and resets in mid-operation) and
recomputed its budgets. Only faults shown with a failing case are recorded.
Every fix below is part of the design that the Uglich-TMU Interface
Specification and the Uglich-TMU Unit Interfaces describe.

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
     - test-top-measure-latency (StartLatency)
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
     - test-axim_* (test_error_responses) for the response path,
       test-top-measure-faults (WritebackError) for LOST events behind a
       back-pressured event path
   * - R8
     - A fenced block's timers return to the heap at fence clear with old
       deadlines, break the event order, and wrap their keys after 2^31 ticks.
     - order violation
     - Fence clear delivers every ARMED entry as a LOST event and never returns
       timers to the heap. A flush keeps only fenced timers in the owner's
       count and reports them.
     - test-top-measure-faults (FenceClearCases, FillErrorLoad),
       test-top-measure-sweep (FlushFenced)
   * - R9
     - After an event write error the owner is disabled, but its undelivered
       events keep quota that no consumer-index write releases.
     - hang
     - A failed ring discards and counts its events and returns their quota. A
       flush resets the ring indices and releases unconsumed quota.
     - test-top-measure-faults (RingWriteErrors)
   * - R10
     - In a 4-line cache a prefetched line is evicted after about 183 cycles,
       so over half of EXPIREs miss and about 1% of events are later than 2
       ticks.
     - target miss
     - Blocks due within one tick plus 256 cycles are prefetched and protected
       until their EXPIRE, at most two ways per set. The walk now fetches
       every block of the next deadline within PREFETCH_LEAD cycles (E11).
     - test-lcache_* (test_protect_limit, test_protect_release),
       test-root_* (test_prefetch_lead), test-top-measure-prefetch
       (PrefetchHalfLoad, PrefetchEvicted)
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
     - test-root_* (test_recent_filter, test_enum_rearmed_block);
       protocol model utm_pipeline, which reaches an insert of deadline T
       behind a parked EXPIRE of T and passes; test-top-measure-expiry
       (StartIntoParkedExpire: RESTARTs and STARTs of T into a block whose
       EXPIRE of T waits on its fill)
   * - R22
     - Two EXPIREs of one deadline are in the window. The first misses and
       parks, the second is offered and refused while the first counts as
       under way, and the first's replay can never be offered, so no leaf
       operation issues again.
     - hang
     - The block emitter is busy only until its item leaves the pipeline,
       also when that item is answered RES_PARKED or RES_RETRY, so a parked
       EXPIRE never holds back the next one.
     - test-top-measure-timeliness (Timeliness at half load: overlapped pops with most EXPIREs missing), test-top-measure-prefetch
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
       handshake), ingress assertions a_gate_hold and a_gate_deadline_kept,
       test-top-measure-expiry-races (GateFullStart)
   * - R24
     - The specification judged a fence clear's fence when its write was
       answered, which can be many cycles after the clear entered the window,
       so a fence set in between had to be cleared and the case of R20
       returned.
     - data corruption
     - The fence is judged when the clear enters the window, before the
       write response.
     - test-lcache_* (test_fence_clear), test-top-measure-fences-behind (StartBehindClear)
   * - R25
     - A fence clear enters the window two cycles after its block was fenced,
       before the allocator has dropped the block's stash slots, and a START
       takes one of them in that cycle. The clear turns the slot FREE and the
       START then writes a FREE slot, with no timer counted in the free
       counts.
     - data corruption
     - A START whose leaf write finds its slot no longer RESERVED writes
       nothing and is delivered as a LOST event.
     - cover property c_start_freed of the leaf-cache checker; test-top-measure-fence-race-a
       and -b (FenceClearRace) place the clear and STARTs around the fill error cycle by cycle,
       but the ports cannot show that a START fell in the gap
   * - E1
     - The first fix of R23 let the root decide no new group while ingress
       held an accepted START or RESTART without a gate entry. Under
       saturation, with 70% of the commands inserts, ingress nearly always
       holds one, so expiry stops for as long as the load lasts.
     - hang
     - Ingress fixes an insert's deadline and takes its gate entry in the
       same cycle, and fixes none while the gate is full. The root never
       waits on ingress.
     - test-ingress_p8_o64 (test_gate_full_deadline),
       test-top-measure-expiry-races (GateFullStart),
       test-top-measure-expiry-load (SaturationTimeliness, which checks the
       lateness bound of the specification while all ports are full)
   * - E2
     - With groups serialized, 7 missing blocks in a tick take about
       6 x 25 + 220 + 20 = 390 cycles against a 384-cycle tick, so the
       backlog grows. Overlapping the groups is no remedy, because the next
       minimum of a hidden block can lie between T and the next deadline and
       is unknown until its EXPIRE runs.
     - target miss
     - Groups stay serialized. The root asks at once for the EXPIRE of every
       block of T in the walk's list, the walk reads past hidden entries and
       prefetches the next group's blocks, and a prefetched fill can be held
       in its MSHR until its EXPIRE joins it.
     - test-root_* (test_outstanding_limit, test_hidden_root_block,
       test_groups_serialized, test_prefetch_next_group), root assertions
       a_raise_room and a_group_serial, make test-top-measure-timeliness at
       seeds 1 to 3 with the group, miss and lateness figures
   * - E3
     - The window row of the plan read as if HARVEST had no entry of its
       own, so STARTs that wait on an empty stash could take every entry and
       lock HARVEST out.
     - hang
     - The specification already holds entries for HARVEST and FENCE_CLEAR
       (R15), and the plan now says so.
     - test-order_* (test_window_full_of_starts), test-order_random_*
       (WindowFullOfStarts)
   * - E4
     - If the younger gate entry of a merged RESTART were retired, a merge
       whose younger deadline is the earlier one would leave the gate
       guarding the later deadline.
     - order violation
     - The specification already keeps the younger entry (R17), and the plan
       now says so.
     - test-order_* (test_restart_merge), test-order_random_* (RestartMerging),
       where the younger RESTART has the earlier deadline and keeps its gate
       entry
   * - E5
     - A prefetched line whose timers are moved far out by STOP or RESTART
       would stay protected and hold half of a 4-way set.
     - target miss
     - The specification already ends the protection on any other change of
       the line's minimum and after three epochs, and the plan now says so.
       Held prefetch fills are bounded in number and time.
     - test-top-measure-prefetch (PrefetchEvicted), test-top-measure-expiry
       (PrefetchMovedOut), test-lcache_random_* (PrefetchHeldExpires)
   * - R26
     - Back-to-back issue with only the pipeline rule of L2. A STOP of a due
       timer in block B misses while every command MSHR is open and is
       answered RES_RETRY. The EXPIRE of B, which entered the window behind
       it, is issued in the cycle in which the STOP's result leaves the
       write stage, so it reaches the tag stage after the STOP has left the
       pipeline and the rule does not see the STOP. The EXPIRE takes a held
       MSHR and parks, and its fill is installed pinned for its replay. If
       the replay is issued while the reissued STOP is in flight, the STOP
       is retried on the pinned line and the EXPIRE runs first, so the timer
       expires although the older STOP should have stopped it. If the
       window has seen the EXPIRE parked first, W1 holds the replay behind
       the retried STOP, the STOP keeps meeting the pinned line, and the pop
       never returns.
     - order violation, hang
     - Keep the time-based rule of L2. A non-replay of a block is answered
       RES_RETRY from a RES_RETRY verdict of that block until the first
       issue that has seen the result (3 cycles in the pipeline model). The
       count must come from the RTL's own latency from verdict to issue.
     - protocol model utm_pipeline with SHADOW = 0 (counterexample 6.9);
       test-lcache_random_* (RetryThenHeldIssue), test-top-measure-models
       (StopRetryAtExpiry, PM-17). The leaf cache keeps a retry record that
       ends after the first handshake following the RES_RETRY result, and
       the window keeps at most one follower of a block in its issue buffer
   * - R27
     - PRESCALE is 1. Block 1 holds a timer of deadline n + 1 at the root. A
       START of duration 0 is accepted into block 0 at now = n, in the cycle
       before the tick, so its deadline is n. In the next cycle now is n + 1
       and the root is due, but the pop gate, which may act one cycle late,
       does not yet hold the START. The root decides n + 1, and the START's
       event of deadline n is written after the event of n + 1. The plan's
       reason for the late gate (an insert accepted in the last cycle cannot
       be due before the next tick) fails for a duration of 0.
     - order violation
     - The root must judge a deadline due against a value of now that is no
       newer than the gate's view of inserts, for example now of the cycle
       before when the gate lags by one cycle. The unit rules must state the
       alignment of the two paths.
     - protocol model utm_pipeline with GATE_LAG = 1 (counterexample 6.10);
       test-top-measure-models and test-top-d4l2-models
       (ZeroDurationAtTick, PM-18), which pass. The alignment is stated in
       the unit rules, section 3.2
   * - R28
     - Under command load the 14 shared MSHRs are open for command misses.
       The walk prefetches two blocks of T + 1 into the two reserved MSHRs,
       and their fills are held until their EXPIREs join them, which cannot
       happen before group T ends. An EXPIRE of T then misses, finds no
       MSHR and is retried until a command fill completes and no command
       miss takes the freed MSHR first, so commands delay expiry, which is
       what the reserved MSHRs are there to prevent.
     - target miss
     - A held prefetch fill gives up its MSHR to an EXPIRE miss that finds
       none free. The fill is then installed as an ordinary prefetch or
       dropped. Since E8 the EXPIRE waits in the leaf cache for that MSHR
       instead of being retried, and no command miss can take it first.
     - test-lcache_random_* (HeldPrefetchYields), test-top-measure-expiry-review
       (ExpiryUnderCommandMisses)
   * - R29
     - A STOP misses on a block whose prefetch fill is held in its MSHR for
       the block's EXPIRE. The plan releases the fill only when that EXPIRE
       joins it or the time bound runs out, so the STOP, every later
       operation of the block and every later response of the STOP's port
       wait for up to a tick plus 256 cycles, or the bound, instead of one
       miss. A SWEEP of an owner flush waits the same way.
     - target miss
     - A held fill is installed as soon as any operation parks on it. Only a
       fill with nothing parked is held.
     - test-lcache_random_* (PrefetchHeldJoinedByExpire),
       test-top-measure-expiry-review (StopOfPrefetchedBlock)
   * - R30
     - An EXPIRE of T parks and hides its block, the fill returns SLVERR and
       fences the block, and the EXPIRE's replay completes FENCED. The change
       says that an executed EXPIRE always sends the block's true minimum.
       Read that way, the fenced block's entry becomes valid again with a
       stale minimum, the root pops it in every later group, and no later
       deadline is ever decided.
     - hang (plan text)
     - An EXPIRE that completes FENCED returns its pop marker and leaves the
       entry not valid, as every operation of a fenced block does. The unit
       rules must say so next to the always-send rule.
     - test-lcache_random_* (HiddenExpireEndings, failed fill case),
       test-top-measure-expiry-review (ExpireFillError),
       test-top-measure-expiry (ParkedExpireFillError)
   * - R31
     - The timeliness budget counts about 25 cycles from one hidden pop to
       the next. The unit rules give 30 cycles for the pop loop on a hit at
       the measurement build, and a hiding update travels the same path from
       the root decision back to the root, less the block minimum reduction
       inside the leaf cache's 9 cycles. At 30 cycles a tick of 8 blocks
       with 4 prefetched ends about 40 + 4 x 30 + 220 = 380 cycles after it,
       4 cycles inside the 384-cycle tick rather than 24.
     - target miss (budget)
     - None in the plan. The budget row should give the measured step, and
       test-top-measure-timeliness decides (E2).
     - make test-top-measure-timeliness at seeds 1 to 3 (E2)
   * - R32
     - As R25, with a HARVEST of the block between the clear and the START.
       All three enter the window in the cycles between the fill error and
       the allocator's fence notice, and the START took its slot from the
       stash before the notice. The clear turns the slot FREE keeping its
       generation g, the HARVEST reserves it again and hands slot and g to
       the stash, and the START finds it RESERVED and arms it with g + 1.
       A later START gets the slot from the stash and answers with
       generation g + 1, the live timer's handle. Its leaf write finds the
       slot ARMED, so it is delivered LOST with that handle.
     - data corruption
     - While a FENCE_CLEAR of a block is in the window, the window takes
       no HARVEST request of that block, so no HARVEST is ordered between
       the clear and a START behind it. A STOP with handover cannot take
       the HARVEST's place, because it needs an ARMED entry and every
       ARMED entry after the clear was reserved by a HARVEST first. The
       START finds its slot FREE and ends LOST as in R25. The allocator
       counts the held request in flight again at the unfence notice, so
       its slots have room in the stash. Answering the HARVEST with no
       slots would have needed a new notice to the allocator.
     - test-order_* (test_clear_harvest_start), test-order_random_*
       (FenceRace, which checks every cycle that no stash slot is ARMED
       and at every take that no other START holds the slot), window
       checker assertions a_harvest_behind_clear and a_take_unique,
       test-alloc_* (test_request_through_clear),
       test-top-measure-fence-harvest (ClearHarvestStart)
   * - E6
     - A level that gives a walk read one read cycle in two while updates
       flow takes only half the updates it is sent. A group's EXPIREs send
       hit and hiding updates at up to one a cycle, and a level has no
       input queue and may not stall its sender, so an update is lost and
       with it a pop marker (the group never ends) or a gate marker (the
       gate never opens).
     - hang, lost minimum
     - Walk and enumeration reads take idle read cycles only. A level
       signals ``root_rd_ready`` in every cycle in which no update enters
       it, and an update always has the read port first.
     - test-level_* (test_reads_under_full_load, 1,200 cycles with an
       update every cycle), level checker assertion on refused updates,
       test-top-measure-group (HeavyTick)
   * - E7
     - With 8 pops outstanding, ticks of 13 or more blocks (one in
       sixteen) need a second fill round trip, the wait takes 3 to 4 ticks
       to drain, and a second heavy tick inside the drain makes late
       events.
     - target miss
     - 16 pops outstanding, 16 EXPIRE entries in the window and a list of
       16 blocks, so one round trip covers ticks of up to about 15 blocks.
     - test-top-measure-group (HeavyTick, WideTick),
       make test-top-measure-timeliness at seeds 1 to 3
   * - E8
     - Commands hold the 14 shared MSHRs. A group's first two misses take
       the held MSHRs, and when they install, prefetches of the next
       deadline take them and keep them until their EXPIREs join, which
       can only happen after the group ends. The group's other misses wait
       until a held fill times out, so commands starve expiry.
     - starvation of expiry, target miss
     - An EXPIRE that finds no free MSHR waits in one of WIN_EXPIRE
       waiting entries of the leaf cache and takes the next MSHR that
       frees. While one waits, no other miss opens an MSHR and no
       prefetch is taken, and held prefetch fills give up their MSHRs.
     - test-lcache_* (test_expire_register_priority,
       test_held_fill_gives_up), test-lcache_random_* (MshrsFull,
       HeldPrefetchYields), test-top-measure-group-races
       (GroupBeyondHeldMshrs), make model (utm_pipeline_priority)
   * - E9
     - EXPIRE(B, T) runs at now = T, then a RESTART or START of deadline T
       into B makes B show T again. A filter of recently popped blocks
       drops B from the group and again from the next decision of T, and
       if it ages only with pops, expiry stops.
     - hang
     - A decision from the root register is never filtered. Walk reads see
       the updates of their row still in the level's pipeline, and a
       listed block whose entry is written after it was read is dropped
       from the list. The filter is cleared at every decision.
     - test-root_* (test_enum_rearmed_block), test-top-measure-group-races
       (RestartAfterPop)
   * - R33
     - The filter of an enumeration keeps a popped block for the rest of
       its group, not only while the block's EXPIRE is outstanding. B1
       is popped and hits, a RESTART of duration 0 re-arms it at T while
       another block of the group waits about 200 cycles for its fill, and
       B1 is popped again only at the next decision, about 190 cycles late.
     - minor
     - The filter holds a block only while its EXPIRE is outstanding. The
       root queues the block of every pop update that enters the last
       on-chip level, takes the oldest one at each pop marker, and clears
       that block from the filter two cycles after the marker (unit rules,
       section 3.3).
     - test-root_* (test_enum_rearmed_block, which requires the second pop
       within the group, before its last marker, and failed before the fix
       at D = 8, LEVELS = 4), root checker assertion a_filter_holds
   * - R34
     - The filter holds the last 2 x WIN_EXPIRE raises. In a group of more
       than 32 blocks a block whose hiding update has not yet reached the
       root can leave it and be asked for a second time.
     - minor
     - The filter is a table of WIN_EXPIRE + 1 blocks, one more than the
       outstanding limit, from which a block leaves only with its own
       marker, so no outstanding block can fall out of it.
     - test-root_* (test_enum_slow_hide_wide_group, a group of 44 blocks
       whose root block hides after 300 cycles, which failed before the fix
       at D = 8, LEVELS = 4), root checker assertions a_raise_open and
       a_filter_room
   * - R35
     - A second group decided in the cycle in which the paused walk's
       re-read is answered clears the walk's resume flag, so the entries
       it scanned before the first group are listed again and one of the
       four prefetch picks is lost or repeated.
     - minor
     - The walk keeps its resume flag through the second pause.
     - test-root_* (test_walk_group_at_resumed_answer, failed before the
       fix at D = 8, LEVELS = 4). The walk of the four earliest blocks
       and this test were replaced by the walk of the next deadline,
       which has no resume flag and starts again after every group.
   * - R36
     - Two sentences of the prefetch rules (unit rules, section 4.6) do
       not match the design. The last WIN_EXPIRE pops need not hold every
       outstanding pop in a group of more than 16 blocks, and a block sent
       recently is sent again after any raise, not only after a decision.
     - minor (text)
     - The text states the design as built. A block prefetched while its
       EXPIRE waits for an MSHR merges into the same MSHR.
     - none (text)
   * - R37
     - Commands older than an EXPIRE miss while the 14 command MSHRs are
       full, are answered RES_RETRY and are ready again at every issue
       slot. The window issues the oldest ready entry first, so the
       EXPIRE reaches the leaf cache only after they drain, and the leaf
       cache's waiting entries (E8) cannot help it.
     - target miss
     - The window issues a ready EXPIRE ahead of every other ready entry,
       keeping it behind older operations of its own block (O1).
     - test-order_* (test_expire_ahead_of_retried_commands,
       test_expire_behind_own_block)
   * - E10
     - Nine prefetches take the MSHRs that seven command misses leave
       free. A RESTART finds no shared MSHR, a prefetch whose read is
       still out gives up MSHR 5, and the RESTART's read goes out with ID
       5. Reads of one ID return in order, so the prefetch's data fills
       the RESTART's MSHR: a false STALE and a line cached under the wrong
       block.
     - data corruption
     - Only a fill whose data has returned gives its MSHR up. A prefetch
       still reading that is chosen is marked to drop its data and frees
       its MSHR when the read returns.
     - test-lcache_* (test_command_behind_reading_prefetches), leaf cache
       checker assertion on read IDs reused while a read is out, make
       model (utm_pipeline)
   * - E11
     - The walk for T + 1 starts about 64 cycles into tick T, before the
       group's hiding updates reach level 1, finds a level-1 entry still
       at T and does not descend it, so a block of T + 1 under it misses.
     - target miss
     - The descent follows entries of the current group's deadline as
       well as of T' and lists only last-level entries of T'.
     - test-root_* (test_prefetch_under_group_entry), make
       test-top-measure-timeliness at seeds 1 to 3 with its held, in
       flight and missed counts
   * - E12
     - A tick of 11 blocks, all held, and 5 busy command MSHRs. A STOP
       finds no shared MSHR and takes the hold of the group's eleventh
       block, which installs unprotected and is evicted by the other ten,
       so the group misses once to save the STOP about 10 cycles.
     - target miss
     - A held fill of the group already decided is never given up. Among
       the others the fill listed for the latest deadline gives up first,
       one per waiting operation, and a command takes only a shared MSHR.
     - test-lcache_* (test_give_up_latest_first,
       test_current_group_holds_kept, test_give_up_at_join),
       test-top-measure-held (HeldTick)
   * - E13
     - Block X, dirty with timer h ARMED for T + 1, is evicted. The
       prefetch of X waits behind the writeback, the write returns SLVERR,
       X is fenced and h is delivered LOST. The prefetch then reads h
       ARMED and installs X on chip while fenced, and a later fence clear
       delivers h as LOST a second time.
     - data corruption
     - Fencing a block cancels its prefetch and drops its held fill. A
       fence clear invalidates any copy of the block on chip before it
       refills it.
     - test-lcache_* (test_fence_prefetch),
       test-top-measure-prefetch-fence (PrefetchBehindFailedWriteback)
   * - E14
     - A block of T' that is already on chip when it is listed is neither
       fetched nor protected, is evicted dirty by command traffic, and its
       EXPIRE then waits for the writeback and a fill.
     - target miss (minor)
     - A prefetch of a block already on chip protects its line.
     - test-lcache_* (test_prefetch_hit_protects)
   * - R38
     - A protected line holds a timer of deadline 2455. Just before that
       EXPIRE runs, a RESTART moves the line's minimum to 2477, which is
       already due, and the change of minimum ends the protection. A
       command's fill evicts the dirty line 28 cycles later, and the
       EXPIRE of 2477 misses and waits for the writeback and then the
       read, about 930 cycles (RandomBackpressure at seed 13, an event
       5,434 cycles after its deadline against a bound of 4,723).
     - target miss
     - A line's protection survives its EXPIRE or a change of its
       minimum when the new minimum is already due, and a line whose
       block has an EXPIRE offered to the leaf cache is not chosen as a
       victim.
     - test-top-measure-backpressure-13 (RandomBackpressure, failed
       before the fix), test-lcache_* (test_expire_room_keeps_line)
   * - R39
     - Memory holds arready low while 4 reads are out, and every port
       sends STOPs and RESTARTs that miss. The read request takes the
       lowest-numbered miss register waiting to issue, and free registers
       are taken lowest first, so the low registers are refilled and
       served again while a high one waits as long as the traffic lasts.
       A STOP accepted at cycle 2,803 is answered at 12,023, and an
       EXPIRE fill waits with it: a timer due at cycle 2,630 has its event
       written at 7,420, where the lateness bound ends at 6,154.
     - hang (bounded by the traffic), target miss
     - EXPIRE fills go to the read port first, and within each class the
       miss register opened first goes first, by an age matrix over the
       miss registers. An EXPIRE that joins a fill waiting to issue makes
       it an EXPIRE fill.
     - test-lcache_* (test_read_order_few_reads, failed before the fix),
       test-top-default-scarce-reads and its -2 and -6 variants
       (ScarceReads, failed before the fix)
   * - R40
     - Every port offers commands without a gap and the window is the
       bottleneck. Port 0 of weight 3 fills its 16-entry reorder buffer,
       drops out of the arbiter's request set and loses its turn, so it
       takes 14% of the commands where the weights give it 30%.
     - minor
     - A port with a full reorder buffer keeps its turn and the grant
       waits for its room. It is passed over only when its response was
       held back in the cycle before, or when none of its responses was
       taken in the 64 cycles before, so that a stopped response stream
       or a command waiting on a miss cannot stop the other ports.
     - test-ingress_* (test_wrr_full_buffer, test_wrr_full_buffer_gaps,
       failed before the fix), test-top-default-shares and
       test-top-d4l2-shares (WeightedShares, failed before the fix)
   * - R41
     - A prefetch of a group block is given up while its read is out and
       is marked to drop its data. The group's EXPIRE of the block joins
       the fill two cycles after the data returns, the drop then replays
       the EXPIRE, which misses and reads the block a second time, and
       the checker's count of hidden EXPIREs, which took a hide ahead of
       an unhide in the same cycle, fires a_hidden_parked at the second
       install.
     - minor (a wrong assertion and a second read)
     - The drop of a given-up fill is decided at the install stage, only
       if nothing has joined it, so a joined fill installs. The checker
       holds its count on a hide and an unhide in the same cycle.
     - test-lcache_* (test_given_up_prefetch_join, failed before the fix)
