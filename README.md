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
models), `make synth` (the default build with memory macros), `make pnr`
(place and route of the D = 8, LEVELS = 3 build), `make eqcheck` (the routed
netlist against the RTL), `make eqcheck-units` (the same synthesis unit by
unit against the RTL) and the gate-level tests `make test-gates-statuses` and
`make test-gates-reset` (the synthesized d4l2 netlist). `make coverage`,
`make model`, `make synth`, `make pnr`, the equivalence checks and the
gate-level tests run outside CI, because each takes from tens of minutes to
hours. The tools that run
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
| Command throughput, 40/30/30 mix, 90% hits | 4 cycles per command (96 M/s) | 3.82 cycles (100.6 M/s) at 89.8% hits, met | `make test-top-measure-perf` |
| Command throughput, random handles | 16 cycles per command (24 M/s) | 15.30 cycles (25.1 M/s), met | `make test-top-measure-perf` |
| Start latency at 95% fill over 10% fill | at most 1.25 | 9.00 over 9.00 cycles, met | `make test-top-measure-burst` |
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
| Layout of the D = 8, LEVELS = 3 build | routed, no DRC, no negative slack | not reached on RTL de50b77 (437,260 cells): with a 60 ps hold margin the repair after the clock tree stopped at its limit of 101,356 hold buffers with 32,458 endpoints short of hold, and global routing still left -211 ps, so the run was stopped there, missed; the earlier release with a 30 ps margin routed with 0 router DRC errors, setup +315 ps and hold -4.9 ps at 16 endpoints | `make pnr` |
| Equivalence of the routed netlist to the RTL | proved | not reached: no routed netlist of this release; a run by hand of its RTL-to-netlist job on the whole design was ended when the machine ran out of memory (checker at 10 GB) | `make eqcheck` |
| Equivalence of the layout build's synthesis to the RTL, unit by unit | proved | proved, every job: the top with the levels and the nine units as black boxes, and each of the nine units (RTL de50b77; one run for the top and utm_ingress, then runs with `EQ_UNIT_LIST` naming the other units) | `make eqcheck-units` |
| Control outputs out of reset from X, synthesized d4l2 netlist | all known | known in every cycle of reset and of the 4,000 cycles after it, with the write data still unknown (RTL de50b77) | `make test-gates-reset` |
| Directed test on the synthesized d4l2 netlist (Statuses) | pass | not reached: the last finished run (RTL de50b77) agreed with the model in every response and account check up to the first leaf check at 16,510 ns, where the bench's gate-level cache reader failed: the simulator shows no object inside the data macro's model, so its array cannot be read by name (three runs) | `make test-gates-statuses` |
| CI time on 8 cores | about half an hour | 2,365 s (39 minutes): lint 175 s, test 1,455 s, elab 6 s, formal 108 s, mutants 621 s, with other simulations sharing the cores for part of the run | `make ci` |

At seeds 2 and 3 the throughput at 90% hits was 3.66 cycles at 88.9% hits
and 3.85 cycles at 89.6% hits. At seed 2 the steering of the traffic missed
90% by more than one point, so ThroughputHits fails its own check there.

`make pnr` lays out the whole design at the reduced D = 8, LEVELS = 3
geometry with the slow and fast corners, from one configuration and SDC in
`syn/`. `make eqcheck` proves the routed netlist equal to the RTL in two
steps, the RTL against the netlist that was laid out and that netlist against
the routed one. `make eqcheck-units` runs the same synthesis with the ports of
the nine units kept and proves each unit against its RTL, and the top, with
the units as black boxes, against the top of the netlist. Its proofs allow an
unknown of the RTL to take any value (reads past the end of an array and one
`parallel_case`), and the top's proof does not look for pulses on clocks and
resets. The gate-level tests run the d4l2 build, the smallest whole design
(404,826 cells), from unknown registers and memories.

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
- The layout build of this release did not reach routing with hold met. With a
  60 ps hold margin, 89,117 endpoints needed hold repair after the clock
  tree and the repair stopped at its buffer limit. In global routing the
  worst hold path was -298 ps before repair and -211 ps after, at ingress
  registers fed from the command ports, where the rows are full of hold
  buffers. The input ports' minimum delay (130 ps) is small against the
  clock insertion delay (up to 600 ps at the slow corner), so an input bit
  such as `s_cmd_tdata[909]` needs up to 500 ps of hold buffers. The margin
  is back at 30 ps, which routed the earlier release 4.9 ps short at 16
  endpoints, and the run has not been repeated.
- The leaf cache alone takes 16.9 cycles per miss end to end on all-miss
  traffic in its own test, close to the 16-cycle budget.
- The last full run of `make ci` took 39 minutes against the half hour
  that the CI aims at, with other simulations sharing the cores for part of
  it. The test step took 24 minutes of it.

Faults found and not fixed:

- After a fence clear, the slot of a START that a fill error delivered as
  LOST is handed out again with that START's generation, so a late STOP or
  RESTART of the LOST handle can act on the new timer (interface
  specification, section 3.4). StartInFencedBlock and FenceClearRace
  (test-top-measure-fences), HotFillErrors (test-top-measure-hot) and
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
  PRESCALE 1 and 2 and passes on this release.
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
- The routed netlist has not been proved equal to the RTL, because no layout
  of this release was finished. A run by hand of the RTL-to-netlist job of
  `make eqcheck` on the whole design was ended when the shared machine ran
  out of memory, with the checker at 10 GB, and the checker's own restart
  was stopped after 13 minutes without an answer. The units were proved from
  a synthesis that keeps their ports (441,974 cells), not from the flat
  netlist that is laid out.
- In `utm_lcache_tags`, `s0_protect_room` is a continuous assignment that
  calls `protect_count`, which reads `line_protect_q` directly rather than
  through an argument. Simulation evaluates the assignment again only when
  `s0_set` changes, while the netlist follows `line_protect_q` at once, so
  simulation and netlist can differ (a finding of the synthesis reference).
- The directed test on the d4l2 netlist (`make test-gates-statuses`) has not
  run to its end. Its last three runs stopped at the first leaf check in the
  gate-level cache reader of the bench, not in the design, because the
  simulator shows no object inside the data macro's model. A view bound into
  the macro model by module name would expose the rows. A run takes about
  20 minutes to reach that check. An earlier run showed that the bench read the response data of
  idle ports, which is unknown in a four-state run. It now reads valid ports
  only, and flags unknown data on a valid port.

The test cases listed in `dv/known_failures.txt` are StartInFencedBlock and
FenceClearRace of test-top-measure-fences, HotFillErrors of
test-top-measure-hot and test_lost_start_generation of the four leaf cache
benches, all of which fail on the first fault above.
