# Uglich-TMU

Uglich-TMU is a hardware timer manager in SystemVerilog for the transport
offload of a DPU. It holds up to 1,048,576 timers with exact 32-bit deadlines
in a D-ary heap of minima whose leaf level lives in DRAM, serves up to 8
command ports and 64 owners with quotas, and writes expiry events to
per-owner rings in memory. One clock (384 MHz in ASAP7) and one active-low
asynchronous reset serve the whole block.

The interface is specified in `doc/interface.rst`, the protocols between the
units in `doc/units.rst`, the protocol models in `doc/protocol_models.rst`,
the review of the plan in `doc/design_review.rst` and the top-level tests in
`doc/test_plan.rst`.

## Block diagram

```
 command streams x PORTS           AXI4-Lite registers
   |            ^ responses                 |
   v            |                           v
 +----------------+                     +-------+
 |    ingress     |<--- now, pop gate --|       |     csr drives the
 +----------------+                     |       |     configuration of
   | commands   ^ completions           | root  |     every unit
   v            |                       |       |
 +----------------+ <---- EXPIRE ------ |       |
 |  order window  |<-- sweep (flush,    +-------+
 |                |    rebuild walks)
 +----------------+ <-- stash, harvest       ^
   | leaf ops   ^ results    +-------+       |
   v            |            | alloc |       |
 +----------------+ -------> +-------+       |
 |  leaf cache    |                          |
 |   (lcache)     | ---- block minima ---> level LEVELS-1 -> ... -> level 1
 +----------------+
   | fills,     | events
   | writebacks v
   |          +-------+
   |          |  evq  |---> interrupts
   |          +-------+
   v              | ring writes
 +----------------------+
 |         axim         |<===> AXI4 memory (leaf blocks, event rings)
 +----------------------+
```

Commands enter through ingress, which checks them, takes quota and computes
deadlines, and pass through the ordering window to the leaf cache. Every
change of a leaf block's minimum travels up the on-chip levels to the root.
When the root's deadline is due, the root issues an EXPIRE down the same
command path, and the events leave through the event queue to the owners'
rings.

## Features

- Up to D^LEVELS timers (D from 4 to 64, LEVELS from 2 to 4), 1,048,576 at
  the default D = 32 and LEVELS = 4
- Exact deadlines compared in serial arithmetic against a 32-bit time base
- START, STOP and RESTART on 1 to 8 AXI4-Stream command ports with weighted
  round-robin, and responses in port order
- 32-bit handles with a 12-bit generation, so a stale handle is refused
- 1 to 64 owners with quotas, per-owner event rings and interrupt moderation
- 4-way write-back leaf cache with 16 MSHRs, two of them held for expiry and
  prefetch, a 16-entry writeback buffer, and back-to-back operations on one
  block with the row forwarded from the write stage
- Ordering window of 64 command entries and 8 EXPIRE entries, with per-block
  order, younger operations of a block issued behind older ones in flight,
  and restart coalescing
- Slot stash filled by STOPs that hand their slot over, and by harvests of
  resident blocks first, over a free-count tree, with slots of resident
  blocks handed out first
- Events in nondecreasing deadline order, and each START ends in exactly one
  event or one successful STOP
- AXI4 memory master (512-bit data, 40-bit address) and AXI4-Lite registers
- Fencing of a leaf block on a fill or writeback error, FENCED answers, LOST
  events and fence clear through a held window entry
- Error handling of event rings (owner disabled, events discarded and
  counted, quota returned), an error log, an error interrupt and per-owner
  START, STOP, EXPIRE and ERROR counters
- Owner flush and minimum rebuild walks that run beside live traffic
- Up to 8 pops of one deadline in flight together, EXPIRE misses hidden from
  the heap while they wait for their fill, and a prefetch walk that fills the
  blocks of the next deadline and may hold a prefetched fill for its EXPIRE

## Running the tests

The command below runs, in turn, lint, every test, the elaboration check, the
proofs and the mutant runs, and writes the time of each to
`build/ci_times.txt`. The CI script `.ci/run` installs the Python packages and
runs the same command.

```
make ci
```

Other targets are `make lint`, `make test`, `make elab`, `make formal`
(bounded proofs of the window and the allocator), `make mutants`,
`make coverage` (every test on Verilator with line and branch coverage and
the cover points, reported in `build/coverage/`), `make model` (protocol
models), `make synth` (the default build with memory macros) and `make pnr`
(place and route of the D = 8, LEVELS = 3 build). `make coverage`,
`make model`, `make synth` and `make pnr` run outside CI. The tools that run
each step and their versions are listed in `tools/README.rst`. Failing test
cases that are kept in the suite are listed in `dv/known_failures.txt`, which
the result check reads, and below.

The shipped builds are listed in `rtl/build_*.f`.

| Build     | D  | LEVELS | PORTS | OWNERS | CACHE_BLOCKS | Use                  |
|-----------|----|--------|-------|--------|--------------|----------------------|
| default   | 32 | 4      | 8     | 64     | 64           | product, `make synth`|
| measure   | 8  | 4      | 8     | 64     | 4            | performance targets  |
| pnr       | 8  | 3      | 8     | 64     | 64           | `make pnr`           |
| d4l2      | 4  | 2      | 8     | 64     | 64           | smallest heap        |
| d64l3     | 64 | 3      | 8     | 64     | 64           | widest block         |
| p1o1      | 32 | 4      | 1     | 1      | 64           | one port, one owner  |

## Measured results

The table below gives each figure with the make target that measured it. The
performance figures are taken at the measurement build at seed 1, with
200-cycle reads and write responses and 16 reads in flight, from the last
full run of `make ci` before this release.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Command throughput, 40/30/30 mix, 90% hits | 4 cycles per command (96 M/s) | 3.84 cycles (99.9 M/s) at 90.3% hits, met (a later run of ThroughputHits alone, with the planned steering) | `make test-top-measure-perf` |
| Command throughput, random handles | 16 cycles per command (24 M/s) | 15.30 cycles (25.1 M/s), met | `make test-top-measure-perf` |
| Start latency at 95% fill over 10% fill | at most 1.25 | 9.00 over 9.00 cycles, met | `make test-top-measure-latency` |
| Burst of 4,096 deadlines on one tick | 12 M events per second | 6.71 cycles per event (57.2 M/s), met | `make test-top-measure-burst` |
| Events within 2 ticks at half load | 99.9% | 97.90% (median 0.95, 99.9th percentile and latest 2.49 ticks late), missed | `make test-top-measure-perf` |
| Pop loop on a cache hit | none (48-cycle budget) | 30 cycles | `make test-top-measure-pop-loop` |
| Random-handle throughput while one owner is flushed | none | 15.11 against 14.70 cycles per command without the flush (1.03 times) | `make test-top-measure-flush` |
| Flush of one owner over a full heap (512 blocks, 4,096 timers) | none | 29,464 cycles | `make test-top-measure-flush` |
| Cells and registers, default build with macros | none | 633,451 cells (128,780 registers), 185,224 µm² | `make synth` |
| Clock, default build with macros | 384 MHz (2,604 ps) | met by the synthesis layout estimate with 2 ps to spare; -676 ps worst path before repair, at 243 endpoints, every one in the allocator's slot stash; none in the window, whose paths this release repaired, missed | `make synth` |
| Mutants caught | every row, at most two waived | 55 of 56 caught, 1 waived as equivalent (M33); 20 rows drawn from the logic added in this release, 6 rows dropped whose lines are gone | `make mutants` |
| Protocol models | pass | pass: utm_message 2,036,487 states, utm_pipeline 383,905 states | `make model` |
| Proofs of window and allocator | pass | bounded, pass at depths 10 (window), 16, 12 (allocator with fence notices) and 21 (stash residency order); none closed unbounded | `make formal` |
| Line and branch coverage, bound checkers excluded | 90% of lines and of branches | 99.7% of lines, 99.3% of branches, from a partial run of the unit benches and the d4l2 top-level targets before this release's last changes (known issues) | `make coverage` |
| Layout of the D = 8, LEVELS = 3 build | routed, no DRC, no negative slack | 302,098 cells routed, 0 router DRC errors, setup +315 ps, hold -4.9 ps at 16 endpoints, missed (an earlier release, not run again) | `make pnr` |
| CI time on 8 cores | about half an hour | 2,365 s (39 minutes): lint 175 s, test 1,455 s, elab 6 s, formal 108 s, mutants 621 s, with other simulations sharing the cores for part of the run | `make ci` |

At seeds 2 and 3 the throughput at 90% hits was 3.39 cycles at 89.7% hits
and 4.94 cycles at 89.9% hits. The hit rate is the bench's count of block
reads on the memory port against the leaf operations of the window.

`make pnr` lays out the whole design at the reduced D = 8, LEVELS = 3
geometry with the slow and fast corners, from one configuration and SDC in
`syn/`.

## Known issues

Targets missed:

- Events within 2 ticks at half the random-handle load: 97.90% at seed 1,
  the latest 2.49 ticks late. This release redesigned the pop path after two
  attempts in the last. Pops of one deadline now go out together (up to 8), a
  missed EXPIRE hides its block so that the next block of the deadline
  reaches the root within one heap latency, and the walk prefetches the next
  deadline's blocks. The share went from 1.21% to 97.90% and the median from
  49.4 ticks late to 0.95. The rest is set by the groups, which stay
  serialized. The blocks of a deadline that were not among the walk's four
  earliest entries reach the root one at a time, about 35 cycles apart, and
  most of them miss the 4-block cache and wait about 220 cycles for a fill,
  so a group of 7 or 8 blocks takes about a tick (Uglich-TMU Design Review
  Record, E2 and R31). At seeds 2 and 3 the share was 93.20% and 65.66%,
  the latest event 2.61 and 3.99 ticks late (`make test-top-measure-perf
  SEED=2` and `SEED=3`).
- Command throughput at 90% hits at seed 3: 4.94 cycles per command
  (77.8 M/s) against 4, at 89.9% hits. The allocator's slot stash was empty
  in 6,952 of the window's 7,404 cycles and a mean of 34 window entries held
  STARTs waiting for a slot, because STOPs handed over only 224 slots. Seeds
  1 and 2 met the target (`make test-top-measure-perf SEED=3`).
- With all 8 ports saturated by short timers (SaturationTimeliness in
  test-top-measure-expiry-load), and at twice the rated miss throughput
  (ExpiryUnderCommandMisses in test-top-measure-expiry-review), expiry falls
  behind the commands. No event and 8 of 32 events were written within 2
  ticks. The lateness bound of the interface specification, which grows with
  the backlog, held in both. The requirement sets the 2-tick figure at half
  load only.
- Synthesis of the default build shows a -676 ps worst path before repair
  at 243 endpoints, every one in the allocator's slot stash. The path runs
  from the leaf cache's harvest notice register through the residency order
  of a new slot against every slot held, into the stash registers, in one
  cycle. The layout estimate meets the clock with 2 ps to spare. The window,
  whose free-entry search, dependency and issue paths failed before, has no
  failing path (the repair of the last release, with a two-entry issue
  buffer, now lands). The stash needs a register stage for the notice, which
  moves the moment a harvest stops counting as in flight and so the FULL
  rule, and was not made in this release.
- The layout build missed hold by 4.9 ps at 16 endpoints after routing, on
  an earlier release. It has not been run again.
- The leaf cache alone takes 16.9 cycles per miss end to end on all-miss
  traffic in its own test, close to the 16-cycle budget.
- The last full run of `make ci` took 39 minutes against the half hour
  that the CI aims at, with other simulations sharing the cores for part of
  it. The test step took 24 minutes of it, most of which was
  test-top-measure-fences. Its cases, FenceClearRace and the start latency
  now run in targets of their own, and the longest targets start first (test
  plan, section 2). `make ci` has not been run since, and the runs of
  `make -j4` over the measurement targets made to time the split did not
  finish on a machine loaded with other simulations.

Faults found and not fixed:

- After a fence clear, the slot of a START that a fill error delivered as
  LOST is handed out again with that START's generation, so a late STOP or
  RESTART of the LOST handle can act on the new timer (interface
  specification, section 3.4). StartInFencedBlock
  (test-top-measure-fences), FenceClearRace (test-top-measure-fence-race-a
  and -b), HotFillErrors (test-top-measure-hot) and
  test_lost_start_generation (leaf cache benches) fail on it. Stepping the generation of every RESERVED entry at the
  clear was tried and taken back, because it also skips a generation on
  slots that were only dropped from the stash, against the same section. The
  fix that fits the specification writes the lost START's own entry, with its
  generation, through a writeback buffer entry.
- A rule that held the allocator to one HARVEST in flight after a returned
  handover credit raised the 90%-hit throughput (3.42 cycles at seed 1), but
  with it a START was answered FULL while a slot was free (test-top-d4l2,
  RandomTraffic, seeds 1 and 2), so it was taken back. The way the rule let
  FULL through was not found.

Weaknesses found and not fixed:

- R27 of the design review record: the pop gate may act a cycle late, and
  the unit rules do not state how the root's due check lines up with the
  gate's view of inserts. ZeroDurationAtTick (test-top-measure-models,
  test-top-d4l2-models) sweeps a START of duration 0 around the tick at
  PRESCALE 1 and 2, and GateSweepAtTick (test-top-measure-gate) sweeps a
  START and a RESTART of a block that is not cached, of duration 0 and 1,
  cycle by cycle around the tick of another due timer at PRESCALE 1, 2 and
  3. Both pass on this release at seed 1, so the order of events held in
  every cycle that was tried, but the rule itself is still unwritten.
- While the fault of the lost START's generation stands, FenceClearRace
  ends at the quiescence after its first round, because the comparison of
  the leaf region fails at once, although the model only records its own
  disagreements in that test. Its later rounds and its check that the
  clears were judged on both sides of the fence do not run, and the table
  of nine offsets in the test plan (section 6.4) comes from an earlier
  release.
- The window keeps at most one follower of a block in its issue buffer,
  because the leaf cache's retry record covers one handshake after a
  RES_RETRY. The proofs cover the window side only, and the message model's
  back-to-back form passed its safety checks but its progress pass did not
  finish in 5 minutes.
- The filter of recently popped blocks holds twice the outstanding limit
  (16), because a walk can read a block's row before its EXPIRE runs.
- A slot that a STOP handed over stays in the stash after its block leaves
  the leaf cache, and is handed out only when no resident slot is left. Such
  slots take stash room that harvests of resident blocks could use.
- The proofs are bounded. abc pdr closed none in 10 minutes, and k-induction
  failed its induction step on the window (a_sweep_done_once) and on the
  allocator (a_counts). Three proof properties have no concurrent SVA in the
  bound checkers: the window's a_not_lost and the allocator's
  a_stash_reserved and a_progress. The allocator's a_full is there in part
  (a_full_empty).
- `make coverage` is not part of CI, because its Verilator builds of the
  top level took over an hour on this machine. Its figures come from a
  partial run of the unit benches (all but the root bench) and the d4l2
  top-level targets, made before the last merges of this release. The
  measurement and default top-level targets have not run on Verilator. Four
  corner-case bins were not hit in that run (restart at root match with
  either outcome, restart raising a block minimum during a sibling fill, fill
  error under load); each was hit in a simulator run.
- The builds with 64 cache lines cannot be made to miss from the ports
  without timers in more than 64 blocks, so the expiry tests that need a
  parked EXPIRE run on the measurement build only, and elsewhere check
  outcomes only. The hit rate of ThroughputHits counts harvest reads as
  misses.
- ERROR_COUNT stays in flip-flops (2,048 bits at 64 owners), because it adds
  whole batches of discarded events at once.
- A prefetch that the leaf cache cannot take holds the walk, so its later
  candidates go stale, and a walk that crosses a tick uses a horizon one tick
  short for its later rows.
- The equivalence check of the routed netlist and the gate-level simulation
  were not run.

The test cases listed in `dv/known_failures.txt` are StartInFencedBlock of
test-top-measure-fences, FenceClearRace of test-top-measure-fence-race-a and
test-top-measure-fence-race-b, HotFillErrors of
test-top-measure-hot and test_lost_start_generation of the four leaf cache
benches, all of which fail on the first fault above.
