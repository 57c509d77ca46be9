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

## Release

This is version 1.0 of the RTL and testbench. It is not yet fit to be
released. A fence clear that meets a fill error in the few cycles before the
allocator hears of the fence can hand out a handle that names a live timer
(a data corruption case found by reasoning, under Known issues), and the
expiry timeliness target and the layout sign-off are missed. Every feature
of the specification is built.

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
(proofs of the window and the allocator), `make mutants`,
`make coverage` (the unit benches and the functional top-level cases on
Verilator with line and branch coverage and the cover points, reported in
`build/coverage/`), `make model` (protocol models), `make synth` (the default build with memory macros), `make pnr`
(place and route of the D = 8, LEVELS = 3 build), `make equiv` (the routed
netlist against the RTL), `make equiv-units` (the same synthesis unit by
unit against the RTL) and the gate-level tests `make test-gates-statuses` and
`make test-gates-reset` (the synthesized d4l2 netlist). `make coverage`,
`make model`, `make synth`, `make pnr`, the equivalence checks and the
gate-level tests run outside CI, because each takes from tens of minutes to
hours. The tools that run each step and their versions are listed in
`tools/README.rst`. Failing test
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
full run of `make ci` on this release.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Command throughput, 40/30/30 mix, 90% hits | 4 cycles per command (96 M/s) | 3.58 cycles (107.2 M/s) at 89.3% hits, met | `make test-top-measure-perf` |
| Command throughput, random handles | 16 cycles per command (24 M/s) | 15.38 cycles (25.0 M/s), met | `make test-top-measure-perf` |
| Start latency at 95% fill over 10% fill | at most 1.25 | 9.00 over 9.00 cycles, met | `make test-top-measure-latency` |
| Burst of 4,096 deadlines on one tick | 12 M events per second | 6.75 cycles per event (56.9 M/s), met | `make test-top-measure-burst` |
| Events within 2 ticks at half load | 99.9% | 84.27% (median 1.37, 99.9th percentile and latest 3.21 ticks late), missed | `make test-top-measure-perf` |
| Pop loop on a cache hit | none (48-cycle budget) | 30 cycles | `make test-top-measure-pop-loop` |
| Random-handle throughput while one owner is flushed | none | 18.37 against 13.99 cycles per command without the flush (1.31 times) | `make test-top-measure-flush` |
| Flush of one owner over a full heap (512 blocks, 4,096 timers) | none | 29,460 cycles | `make test-top-measure-flush` |
| Cells and registers, default build with macros | none | 620,077 cells (124,883 registers), 184,098 µm², by unit below | `make synth` |
| Clock, default build with macros | 384 MHz (2,604 ps) | met: +7.5 ps worst path before repair, no failing endpoint, and the synthesis layout estimate meets the clock with 39 ps to spare | `make synth` |
| Mutants caught | every row, at most two waived | 57 of 59 caught, 2 waived (M33 as equivalent, M70 as changing only where harvests are found); 10 rows drawn from the logic added in this release, 7 rows dropped whose lines are gone | `make mutants` |
| Protocol models | pass | pass: utm_message 2,036,487 states, utm_pipeline 383,905 states | `make model` |
| Proofs of window and allocator | pass | pass: 12 of 32 properties proved (8 of the window's, 4 of the allocator's), 20 bounded at depths 10 (window), 16, 12 (allocator with fence notices) and 21 (stash residency order), listed in known issues | `make formal` |
| Line and branch coverage, bound checkers excluded | 90% of lines and of branches | 99.9% of lines, 99.5% of branches, all 13 corner-case bins hit, in one call on this release's RTL before its last model change (one run failed on the model bound that change corrects) | `make coverage` |
| Layout of the D = 8, LEVELS = 3 build | routed, no DRC, no negative slack | not reached on RTL de50b77 (437,260 cells): with a 60 ps hold margin the repair after the clock tree stopped at its limit of 101,356 hold buffers with 32,458 endpoints short of hold, and global routing still left -211 ps, so the run was stopped there, missed; the earlier release with a 30 ps margin routed with 0 router DRC errors, setup +315 ps and hold -4.9 ps at 16 endpoints | `make pnr` |
| Equivalence of the routed netlist to the RTL | proved | not reached: no routed netlist of this release; a run by hand of its RTL-to-netlist job on the whole design was ended when the machine ran out of memory (checker at 10 GB) | `make equiv` |
| Equivalence of the layout build's synthesis to the RTL, unit by unit | proved | proved, every job: the top with the levels and the nine units as black boxes, and each of the nine units (RTL de50b77; one run for the top and utm_ingress, then runs with `EQ_UNIT_LIST` naming the other units) | `make equiv-units` |
| Control outputs out of reset from X, synthesized d4l2 netlist | all known | known in every cycle of reset and of the 4,000 cycles after it, with the write data still unknown (RTL de50b77) | `make test-gates-reset` |
| Directed test on the synthesized d4l2 netlist (Statuses) | pass | not reached: the last finished run (RTL de50b77) agreed with the model in every response and account check up to the first leaf check at 16,510 ns, where the bench's gate-level cache reader failed: the simulator shows no object inside the data macro's model, so its array cannot be read by name (three runs) | `make test-gates-statuses` |
| CI time on 8 cores | about half an hour | 2,732 s (46 minutes): lint 96 s, test 1,682 s, elab 8 s, formal 292 s, mutants 654 s, with three other simulations sharing the cores during the test step, missed | `make ci` |

At seeds 2 and 3 the throughput at 90% hits was 3.85 cycles at 86.7% hits
and 3.86 cycles at 90.9% hits. The hit rate is the bench's count of block
reads on the memory port against the leaf operations of the window.

### Synthesis by unit

The table below gives the default build by unit, as `make synth` writes it to
`build/synth/units.rpt` from the hierarchy report of the synthesis. Every
module is kept as a module, but logic is still optimized across the borders,
so the rows add up to the netlist of a flat synthesis. The row of `utm_top`
holds the cells that synthesis left between the modules after optimizing
across their borders, most of them inverters.

| Unit | Cells | Area (µm²) | Registers | Macros |
|---|---:|---:|---:|---:|
| utm_alloc | 25,976 | 11,625.5 | 5,042 | 30 |
| utm_axim | 5,321 | 938.3 | 1,890 | 0 |
| utm_csr | 54,845 | 9,585.1 | 13,102 | 2 |
| utm_evq | 61,571 | 10,714.6 | 12,760 | 4 |
| utm_ingress | 64,908 | 9,413.5 | 13,107 | 0 |
| utm_lcache | 102,066 | 48,090.7 | 21,895 | 52 |
| utm_level 1 | 46,609 | 8,242.0 | 14,707 | 0 |
| utm_level 2 | 42,982 | 11,780.9 | 10,653 | 23 |
| utm_level 3 | 44,714 | 50,805.4 | 9,781 | 160 |
| utm_order | 114,020 | 15,925.2 | 14,765 | 0 |
| utm_reset_sync | 3 | 0.8 | 2 | 0 |
| utm_root | 38,548 | 5,666.6 | 6,881 | 0 |
| utm_sweep | 2,062 | 285.4 | 298 | 0 |
| utm_top (own logic) | 16,452 | 1,024.2 | 0 | 0 |
| total | 620,077 | 184,098.3 | 124,883 | 271 |

### Register groups

The table below lists the largest register groups of the default build, read
from the register record that `make synth` writes (`build/synth/registers.txt`).
Groups that repeat per port are added up. A group is kept in flip-flops when it
is below the 4,096 bits of the smallest array that goes to the memory macros,
or for the reason given.

| Unit | Group | Bits | Contents | Reason for flip-flops |
|---|---|---|---|---|
| utm_level (levels 1, 2, 3) | `stage_entry_q` | 7,680, 6,880, 6,080 | the merged row of each update from s2 to the echo stage | pipeline register: the write stage writes the row from it, and younger updates of the row are forwarded from every stage |
| utm_level (each) | `key_s2`, `root_rd_data` | 1,024 and 1,056 each | row keys into the comparator tree, row read for the prefetch walk | pipeline registers |
| utm_level 1 | `rows_q` and its read register | 1,589 and 1,589 | the one row of level 1 | below 4,096 bits, and level 1 is registers by design |
| utm_order | `entry_q` | 5,568 | 74 window entries: kind, slot, owner, deadline, tag, gate entry, response slot | written by up to four sources in one cycle (command, EXPIRE, HARVEST or fence clear, sweep) and by the stash take, read through the one-hot pick in the cycle of the pick, with kind, slot and owner compared in all entries at once for merging |
| utm_order | `age_q`, `match_q` | 2,701 each | age and same-block matrices | read in full every cycle |
| utm_order | `block_q` | 1,110 | block of each entry | compared in all entries at once |
| utm_evq | producer-index queue | 4,672 before, 0 now | owner, count, value and address of up to 64 producer-index writes | moved behind `utm_ram_1r1w` in this release |
| utm_evq | ring indices (six arrays) | 6 x 1,344 | issue, done, consumer, sent, written and acknowledged index of each ring | each below 4,096 bits, read and written for different owners by several stages in one cycle, and shown to the registers in full |
| utm_evq | `event_wr_q`, moderation counts | 1,376 and 1,536 | event writes awaiting their response, interrupt moderation | below 4,096 bits |
| utm_csr | owner table | 8,128 in six arrays | ring base, producer-index address, quota, moderation, port mask | each below 4,096 bits, and driven to the units as plain registers |
| utm_csr | `error_events_q`, `low_q` | 2,048 and 1,536 | ERROR_COUNT, low bits of the other counters | below 4,096 bits, and ERROR_COUNT adds whole batches at once |
| utm_ingress | reorder buffers | 8 x 912 | response metadata, 16 entries per port | each below 4,096 bits and shallower than the smallest macro |
| utm_ingress | port queues, `count_q` | 1,744 and 1,344 | command queues, quota counts | below 4,096 bits, and every count is compared every cycle |
| utm_root | `gate_deadline_q`, `snap_gate_key_q` | 2,048 each | the 64 entries of the pop gate | compared in all entries at once |
| utm_lcache | `line_min_q` | 3,392 | minimum of each line | below 4,096 bits |
| utm_lcache | `leaf_q`, `row_s2_q`, `row_s3_q`, `line_dirty_q` | 2,080, 2,048, 2,048, 2,048 | reduction input, pipeline rows, dirty masks | pipeline registers, and the dirty masks are read for several lines in one cycle |
| utm_alloc | `line_block_q`, free-count rows, `stash_q` | 960, 1,536, 512 | resident blocks, level-1 free counts and their read stage, stash | below 4,096 bits |

The producer-index queue of the event queue moved to two 64 x 64
register-file macros in this release, which took 4,672 flip-flops out of the
128,780 registers of the last release. The levels hold 35,141 of the
registers, and 20,640 of those are the copies of rows in flight. A level could write its merged entries at s2 and only the row
minimum at the write stage, keeping the minima in an array of their own with
their own forwarding. One copy of the row would then be left in flight per
level, about 16,000 fewer flip-flops at the default build. Of the window
entries, only deadline and tag (3,256 bits) are read by the pick alone. A RAM
for them would need a write port for commands and one for EXPIREs, and a read
stage in the issue path, which adds a cycle of issue latency. Neither change
was made in this release. The leaf cache and the allocator hold no array over
4,096 bits. Their owners could still move `line_min_q` of the leaf cache into a
64 x 64 register-file macro, because it is written and read for one line a
cycle, if its read is issued a cycle earlier.

`make pnr` lays out the whole design at the reduced D = 8, LEVELS = 3
geometry with the slow and fast corners, from one configuration and SDC in
`syn/`. `make equiv` proves the routed netlist equal to the RTL in two
steps, the RTL against the netlist that was laid out and that netlist against
the routed one. `make equiv-units` runs the same synthesis with the ports of
the nine units kept and proves each unit against its RTL, and the top, with
the units as black boxes, against the top of the netlist. Its proofs allow an
unknown of the RTL to take any value (reads past the end of an array and one
`parallel_case`), and the top's proof does not look for pulses on clocks and
resets. The gate-level tests run the d4l2 build, the smallest whole design
(404,826 cells), from unknown registers and memories.

### Coverage

The coverage figures per unit are listed below, from one call of
`make coverage` with 6 jobs on this release's RTL before its timing repairs
(1,676 s on a machine shared with other simulations). The call merges the 50
runs of the coverage list (test plan, section 7.1). Every run passed but
HotReset of top-d4l2-hot, which failed on the reference model's FULL bound
that this release then corrected. Lines and branches are the points that
Verilator counts, and the bound checkers are left out.

| Unit | Lines | Branches |
|---|---|---|
| ingress | 323 of 323 (100.0%) | 119 of 120 (99.2%) |
| order | 438 of 438 (100.0%) | 198 of 198 (100.0%) |
| alloc | 377 of 377 (100.0%) | 161 of 162 (99.4%) |
| lcache | 885 of 886 (99.9%) | 326 of 328 (99.4%) |
| axim | 75 of 75 (100.0%) | 46 of 46 (100.0%) |
| level | 130 of 130 (100.0%) | 68 of 68 (100.0%) |
| root | 365 of 368 (99.2%) | 108 of 110 (98.2%) |
| evq | 445 of 445 (100.0%) | 200 of 200 (100.0%) |
| sweep | 125 of 126 (99.2%) | 61 of 62 (98.4%) |
| csr | 436 of 436 (100.0%) | 134 of 134 (100.0%) |
| ram | 23 of 23 (100.0%) | 14 of 14 (100.0%) |
| reset_sync | 7 of 7 (100.0%) | 2 of 2 (100.0%) |
| pkg | 10 of 10 (100.0%) | 0 of 0 (100.0%) |
| **total** | 3,639 of 3,644 (99.9%) | 1,437 of 1,444 (99.5%) |

The points not reached were `utm_alloc.sv` line 377, `utm_ingress.sv` line
562, `utm_lcache_reduce.sv` lines 33 and 34, `utm_lcache_wb.sv` line 176,
`utm_root.sv` lines 303 and 304, `utm_root_walk.sv` lines 273, 504 and 505,
and `utm_sweep.sv` lines 120 and 130. Two of them (`utm_root_walk.sv` line
273 and `utm_sweep.sv` line 130) are case defaults. No test was written for
the others in this release. All 13 corner-case bins of the cover points were
hit.

## Known issues

Targets missed:

- Events within 2 ticks at half the random-handle load: 84.27% at seed 1,
  the median event 1.37 ticks late and the latest 3.21
  (`make test-top-measure-perf`). The share was 95.98% on this release
  before the timing repairs of the leaf cache, window and allocator, and
  97.90%, 93.20% and 65.66% at seeds 1, 2 and 3 on the last release. The
  cause of the drop was not looked for, and seeds 2 and 3 were not run on
  this release. Pops of one deadline go out together (up to 8), a missed
  EXPIRE hides its block so that the next block of the deadline reaches the
  root within one heap latency, and the walk prefetches the next deadline's
  blocks. The rest is set by the groups, which stay serialized. The blocks
  of a deadline that were not among the walk's four earliest entries reach
  the root one at a time, about 35 cycles apart, and most of them miss the
  4-block cache and wait about 220 cycles for a fill, so a group of 7 or 8
  blocks takes about a tick (Uglich-TMU Design Review Record, E2 and R31).
- ThroughputHits steers its traffic to 90% hits within one point at seeds 1
  and 3 but not at seed 2, where the window ran at 86.7% hits (3.85 cycles
  per command), so the case fails its own hit-rate check there
  (`make test-top-measure-perf SEED=2`, not run by CI). On the RTL before
  this release's allocator and timing changes, seed 3 took 4.94 cycles per
  command at 89.9% hits, with the slot stash empty in most cycles. On this
  release seed 3 takes 3.86 cycles at 90.9%.
- With all 8 ports saturated by short timers (SaturationTimeliness in
  test-top-measure-expiry-load), and at twice the rated miss throughput
  (ExpiryUnderCommandMisses in test-top-measure-expiry-review), expiry falls
  behind the commands. No event and 8 of 32 events were written within 2
  ticks. The lateness bound of the interface specification, which grows with
  the backlog, held in both. The requirement sets the 2-tick figure at half
  load only.
- The layout build of this release did not reach routing with hold met
  (`make pnr`, run on the RTL before this release's changes). With a 60 ps
  hold margin, 89,117 endpoints needed hold repair after the clock tree and
  the repair stopped at its buffer limit. In global routing the worst hold
  path was -298 ps before repair and -211 ps after, at ingress registers fed
  from the command ports. The input ports' minimum delay (130 ps) is small
  against the clock insertion delay (up to 600 ps at the slow corner), so an
  input bit such as `s_cmd_tdata[909]` needs up to 500 ps of hold buffers.
  The input delays of `syn/utm.sdc` must be set against the clock insertion
  delay. The margin is back at 30 ps, which routed the earlier release
  4.9 ps short at 16 endpoints, and the run has not been repeated.
- The routed netlist has not been proved equal to the RTL, because no
  layout of this release was finished. A run by hand of the RTL-to-netlist
  job of `make equiv` on the whole design ran out of memory with the
  checker at 10 GB. The units were proved from a synthesis that keeps their
  ports (`make equiv-units`, 441,974 cells), not from the flat netlist that
  is laid out.
- The directed test on the d4l2 netlist (`make test-gates-statuses`) has not
  run to its end. It agreed with the model up to the first leaf check, where
  the bench's gate-level reader of the leaf region failed, because the
  simulator shows no object inside the data macro's model. A view bound into
  the macro model by module name would expose the rows.
- `make coverage` is not part of CI. One call of it on this release's RTL,
  on a machine shared with other simulations, took 1,676 s with 6 jobs, and
  on 8 idle cores it would add about 12 minutes to the 46 minutes that the
  other checks took in the last full run, against the half hour that CI
  aims at. In that call every run passed but HotReset of top-d4l2-hot,
  which failed on the reference model's FULL bound that this release
  corrects.
- The last full run of `make ci` took 46 minutes against the half hour
  that CI aims at. The test step took 28 minutes of it, with three other
  simulations sharing the cores, and its last target to finish was the
  Verilator run of test-top-d4l2, whose model is built after the simulator
  targets. In that run FenceClearRace of test-top-measure-fence-race-b
  failed its own check that its rounds straddle the fence, and three mutant
  rows of the leaf cache tags pointed one line above their text. The -6
  round now runs in both halves and the three rows were moved, and each
  was run again alone and passed or was caught. The run was not repeated as
  a whole.
- The leaf cache alone takes 16.9 cycles per miss end to end on all-miss
  traffic in its own test, close to the 16-cycle budget.

Faults found and not fixed:

- Found by reasoning and not tested: a fence clear, a HARVEST and a START
  of one block that all enter the window, in that order, in the few cycles
  between a fill error and the allocator's fence notice. The START took its
  slot from the stash before the notice. The clear frees the slot, the
  HARVEST reserves it again with the same generation, and the START then
  arms it. The stash hands the same slot and generation to a later START,
  whose leaf write is delivered LOST with the handle of the live timer. This
  blocks the release. A window that answers a HARVEST of a block with no
  slots while a fence clear of that block is in the window would close it.

Weaknesses found and not fixed:

- Synthesis of the default build meets the clock before repair by only
  7.5 ps, in the window's issue buffer, and the layout estimate by 39 ps.
  From one synthesis to the next, after small changes elsewhere in the
  design, paths of 20 to 210 ps before repair came and went in other units.
  In the runs before the last one these were the carry chain into the
  popped keys of the prefetch walk (-42 ps), the prescaler write of the
  registers (-22 ps) and the second level of the level tree in the layout
  estimate (-40 ps). They were not changed, so they may show again.
- A START delivered LOST at a fenced block writes its entry to memory so
  that its slot keeps the LOST handle's generation. If that write fails, the
  entry may keep the generation before it. The failure is logged as a
  writeback error of the block, for which software must zero the block
  before the fence clear (interface specification, sections 12.1 and 12.3).
  A clear without that zeroing hands the slot out again with the LOST
  handle's generation.
- A rule that held the allocator to one HARVEST in flight after a returned
  handover credit raised the 90%-hit throughput (3.42 cycles at seed 1), but
  its FULL failures in test-top-d4l2 RandomTraffic were judged by the
  reference model's FULL bound that this release corrects. The rule was not
  tried again.
- The window keeps at most one follower of a block in its issue buffer,
  because the leaf cache's retry record covers one handshake after a
  RES_RETRY. The proofs cover the window side only, and the message model's
  back-to-back form passed its safety checks but its progress pass did not
  finish in 5 minutes.
- The window pushes its issue buffer from the OR of the ready entries, which
  is right only while the pick holds exactly one entry whenever any is
  ready. The checker's a_pick_any asserts it in simulation, and no proof
  covers it.
- The filter of recently popped blocks holds twice the outstanding limit
  (16), because a walk can read a block's row before its EXPIRE runs.
- A slot that a STOP handed over stays in the stash after its block leaves
  the leaf cache, and is handed out only when no resident slot is left. Such
  slots take stash room that harvests of resident blocks could use.
- 20 of the 32 proof properties are proved only to a bound. They are the
  window's a_block_order, a_retry_alone, a_open_once, a_cpl_once,
  a_not_lost, a_cpl_progress, a_retire_once, a_marker_once, a_sweep_max and
  a_sweep_done_once at depth 10, and the allocator's a_stash_unique,
  a_stash_reserved, a_counts, a_root, a_full, a_stash_resident_first,
  a_stash_offer, a_progress, a_stash_room and a_reserved_kept at depths
  16, 12 (with fence notices) and 21 (stash residency order). abc pdr left
  them undecided in 10 minutes (a_stash_room, which now counts the harvest
  notice stage, in 15 minutes alone), and k-induction failed its induction
  step on the window's a_cpl_once and on the allocator's a_counts and
  a_root. The other 12 are proved by abc pdr (`doc/test_plan.rst`, section
  9). At depth 16 the allocator proof cannot fill the 16 slots of its heap,
  so a_full never meets a heap with no FREE entry. FULL against a slot in
  the notice stage is checked by the allocator's unit tests
  (test_stage_meets_last_take).
- The reference model judges each START's OK and FULL on its own, so two
  answers that are each legal alone but impossible together are not caught
  (a FULL behind another FULL is). Its OK bound counts a timer with any
  RESTART in flight, and every timer of an owner being flushed, as possibly
  ended, which is looser than the specification needs.
- Mutant M70 survives and is waived: it only changes where harvests are
  found, which no unit check measures (`dv/mutants/waivers.csv`).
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
- The first START after ENABLE waits about one memory round trip for the
  first harvest, and its deadline may be fixed up to that long before its
  response (interface specification, section 4.1). A test that times a
  command from a START's latest deadline must allow for it.

No test case is listed in `dv/known_failures.txt`.
