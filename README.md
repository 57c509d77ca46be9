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

This is version 1.1 of the RTL and testbench. Every feature of the
specification is built, and no data corruption or hang is known. The
sign-off was taken on the RTL of this release:

- `make synth` meets the clock at the slow corner before repair, with
  56.0 ps to spare on the worst path, and its estimate of the layout meets
  it with 37 ps.
- `make pnr` lays out the D = 8, LEVELS = 3 build from the start with every
  net routed, no router DRC error and no negative setup or hold slack at
  the slow and fast corners.
- `make equiv` proves the routed netlist equal to the RTL, through the
  netlist that was laid out.
- The synthesized d4l2 netlist passes a top-level test checked by the
  reference model, and started from unknown values it leaves reset with
  every control output known.

Version 1.1 differs from 1.0 in four changes to the RTL. The root's filter
of popped blocks holds a block only while its EXPIRE is outstanding, so a
block re-armed at the group's deadline after its EXPIRE ran is popped again
within the same group, and no block of a group larger than the filter is
asked for twice (Uglich-TMU Design Review Record, R33 and R34). The ingress
arbiter and the head of the window's issue buffer were restructured for the
clock without a change of cycle timing. The allocator, the registers and
the event queue pick their lowest set bits through the shared helper, and
the window's merge candidate is built by field names.

The release ships with the known issues listed below. The expiry
timeliness target is met at one seed of three, one event of a random run
with slow and back-pressured memory is written later than the lateness
bound of the specification, one proof property is proved only to a bound,
and the CI takes about an hour instead of half an hour.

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
- Ordering window of 64 command entries and 16 EXPIRE entries, with per-block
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
- Expiry in groups of one deadline: a walk of the levels lists every block
  of the due deadline and the root asks for up to 16 EXPIREs of them at once,
  EXPIRE misses are hidden from the heap while they wait for their fill, and
  a prefetch walk fills the blocks of the next deadline meanwhile
- EXPIREs ahead of other work: the window issues a ready EXPIRE first, and
  an EXPIRE that finds no free MSHR waits in the leaf cache for the next one
  that frees, ahead of commands and prefetches

## Running the tests

The command below runs lint, every test, the elaboration check, the
coverage run, the proofs and the mutant runs under one make, side by side on
the job slots that make is given, and writes the time of each check to
`build/ci_times.txt` and of each target to `build/ci_targets.txt`. The CI
script `.ci/run` installs the Python packages and runs the same command.

```
make ci
```

Other targets are `make lint`, `make test`, `make elab`, `make formal`
(proofs of the window and the allocator), `make formal-long` (the proofs
that take longer than CI allows), `make formal-reach` (the allocator's deep
states reached from reset), `make mutants`,
`make coverage` (the unit benches and the functional top-level cases on
Verilator with line and branch coverage and the cover points, reported in
`build/coverage/`), `make model` (protocol models), `make synth` (the default build with memory macros), `make pnr`
(place and route of the D = 8, LEVELS = 3 build), `make equiv` (the routed
netlist against the RTL), `make equiv-units` (the same synthesis unit by
unit against the RTL), the gate-level tests `make test-gates-statuses` and
`make test-gates-reset` (the synthesized d4l2 netlist), and the long
measurement `make test-top-measure-timeliness` (events within 2 ticks over at
least 4,000 events). `make model`, `make formal-long`, `make formal-reach`, `make synth`,
`make pnr`, the equivalence checks, the gate-level tests and the timeliness
measurement run outside CI,
because each takes from tens of minutes to hours. The tools that run each step and their versions are listed in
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
full run of `make ci` on this release, except the timeliness figure, which
`make test-top-measure-timeliness` measures at seeds 1 to 3 on the same RTL.
Every performance figure of this release, the three timeliness runs among
them, is the same to the cycle as in release 1.0.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Command throughput, 40/30/30 mix, 90% hits | 4 cycles per command (96 M/s) | 3.65 cycles (105.2 M/s) at 89.5% hits, met | `make test-top-measure-perf` |
| Command throughput, random handles | 16 cycles per command (24 M/s) | 15.38 cycles (25.0 M/s), met | `make test-top-measure-perf` |
| Start latency at 95% fill over 10% fill | at most 1.25 | 9.00 over 9.00 cycles, met | `make test-top-measure-latency` |
| Burst of 4,096 deadlines on one tick | 12 M events per second | 7.36 cycles per event (52.2 M/s), met | `make test-top-measure-burst` |
| Events within 2 ticks at half load | 99.9% | 99.75%, 99.66% and 99.91% at seeds 1, 2 and 3 (median 0.74 ticks late, latest 2.20, 2.57 and 2.07), missed at seeds 1 and 2 | `make test-top-measure-timeliness` |
| Heavy tick: 16 missing blocks due on one deadline under full command load | every event within 2 ticks (768 cycles) | last event 406 cycles after the deadline, met | `make test-top-measure-group` |
| Pop loop on a cache hit | none (48-cycle budget) | 30 cycles | `make test-top-measure-pop-loop` |
| Random-handle throughput while one owner is flushed | none | 18.37 against 13.99 cycles per command without the flush (1.31 times) | `make test-top-measure-flush` |
| Flush of one owner over a full heap (512 blocks, 4,096 timers) | none | 29,460 cycles | `make test-top-measure-flush` |
| Cells and registers, default build with macros | none | 650,223 cells (128,504 registers), 188,340 µm², by unit below | `make synth` |
| Clock, default build with macros | 384 MHz (2,604 ps), no negative slack at the slow corner | met before repair: worst path +56.0 ps, no failing endpoint; the synthesis estimate of the layout meets the clock with 37 ps to spare | `make synth` |
| Mutants caught | every row, at most two waived | 78 of 80 caught, 2 waived (M33 as equivalent, M70 as changing only where harvests are found); M94 to M96 were added on the new logic of the ingress arbiter and the root's pop filter, and 25 rows moved with their lines | `make mutants` |
| Protocol models | pass | pass: the message model, its back-to-back instance, the pipeline model with group listings and the MSHR priority, and its priority instance (doc/protocol_models.rst) | `make model` |
| Proofs of window and allocator | pass | pass: 34 of 35 properties proved, 31 of them in CI and a_counts, a_root and a_full in 190 s by `make formal-long`; a_stash_not_armed is proved without early fence clears and bounded at depth 20 with them; a_progress bounded at depths 16, 12 (with fence notices) and 21, listed in known issues | `make formal`, `make formal-long` |
| Line and branch coverage, bound checkers excluded | 90% of lines and of branches | 100.0% of lines (3,837) and of branches (1,514), 65 of 65 cover-point bins hit with all 13 corner cases, from the coverage check of the last full run of `make ci` | `make coverage` |
| Layout of the D = 8, LEVELS = 3 build, slow and fast corners | every net routed, no router DRC error, no negative setup or hold slack | met from the start: 0 router DRC errors, setup +189.7 ps (slow) and +937.9 ps (fast), hold +78.8 ps (slow) and +29.7 ps (fast), 739,709 cells and 16 macros with 83,463 hold buffers, 39 min and 8.2 GB on 6 cores | `make pnr` |
| Equivalence of the netlist laid out to the RTL, unit by unit | proved | proved: the top with the units as black boxes (37 s, 0.6 GB), the eight other units (7 s to 5 min 32 s), the window with its five parts as black boxes (11 s) and each part alone (9 s to 1 min 16 s), at most 1.5 GB each | `make equiv-units` |
| Equivalence of the routed netlist to the netlist laid out | proved | proved, registers paired one to one and the 16 macros compared at their pins (49 s, 1.5 GB) | `make equiv-routed` |
| Control outputs out of reset from X, synthesized d4l2 netlist (401,519 cells) | all known | known in every cycle of reset and of the 4,000 cycles after it | `make test-gates-reset` |
| Directed test on the synthesized d4l2 netlist (Statuses) | pass | pass, every response, account and leaf check against the model, ending at 23,740 ns as the RTL run does (27 min beside other jobs) | `make test-gates-statuses` |
| CI time on 8 cores | about half an hour | 4,478 s (75 minutes) for 248 checks, all passing, on a clean clone with an empty HOME, with the layout, the equivalence checks, the gate-level tests and the three timeliness runs sharing the machine for most of it; release 1.0's run alone on the machine took 3,860 s, missed | `make ci` |

At seeds 1, 2 and 3 the steering of the 90%-hit run held the window at
89.5%, 90.0% and 90.4% hits, at 3.65, 3.58 and 3.59 cycles per command. The
hit rate is the bench's count of block reads on the memory port against the
leaf operations of the window.

### Synthesis by unit

The table below gives the default build by unit, as `make synth` writes it to
`build/synth/units.rpt` from the hierarchy report of the synthesis. Every
module is kept as a module, but logic is still optimized across the borders,
so the rows add up to the netlist of a flat synthesis. The row of `utm_top`
holds the cells that synthesis left between the modules after optimizing
across their borders, most of them inverters. The last two columns give the
change against release 1.0, whose default build had 650,240 cells and
128,468 registers. The root's filter of outstanding pops and its queue of
pop updates add 24 registers, and the one-hot state of the ingress arbiter
adds 12. The other changes of cells come from synthesis choosing other
structures after small RTL changes.

| Unit | Cells | Area (µm²) | Registers | Macros | Cells added | Registers added |
|---|---:|---:|---:|---:|---:|---:|
| utm_alloc | 25,675 | 11,573.1 | 5,042 | 30 | -43 | +0 |
| utm_axim | 5,348 | 940.7 | 1,890 | 0 | +22 | +0 |
| utm_csr | 55,159 | 9,600.4 | 13,102 | 2 | -103 | +0 |
| utm_evq | 60,567 | 10,636.3 | 12,760 | 4 | -399 | +0 |
| utm_ingress | 64,807 | 9,410.2 | 13,119 | 0 | +61 | +12 |
| utm_lcache | 100,760 | 48,155.6 | 22,539 | 52 | +417 | +0 |
| utm_level 1 | 49,164 | 8,552.0 | 14,711 | 0 | +570 | +0 |
| utm_level 2 | 46,966 | 12,206.2 | 10,657 | 23 | +1,322 | +0 |
| utm_level 3 | 46,200 | 51,115.6 | 9,785 | 160 | -554 | +0 |
| utm_order | 126,998 | 17,726.0 | 16,456 | 0 | -2,083 | +0 |
| utm_reset_sync | 3 | 0.8 | 2 | 0 | +0 | +0 |
| utm_root | 51,012 | 7,120.8 | 8,143 | 0 | +200 | +24 |
| utm_sweep | 2,055 | 287.0 | 298 | 0 | +29 | +0 |
| utm_top (own logic) | 15,509 | 1,015.3 | 0 | 0 | +544 | +0 |
| total | 650,223 | 188,340.1 | 128,504 | 271 | -17 | +36 |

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
`syn/`. It lays out the synthesis that keeps the ports of the nine units
and of the window's five parts, so that the proofs of `make equiv-units`
hold for the netlist that was laid out. The ports are timed against virtual clocks that carry the clock
insertion delay, inputs at the slow corner's and outputs at the fast
corner's (`syn/utm.sdc`). `make equiv` proves the chain in two links:
`make equiv-units` proves each unit of that netlist against its RTL, and the
top, with the units as black boxes, against the top of the netlist. The
window is proved the same way, with its parts as black boxes, and each part
alone with the parameters of its instance. `make equiv-routed` then
proves the routed netlist, which the router links flat, against the
netlist that was laid out. The unit proofs allow an unknown of
the RTL to take any value (reads past the end of an array and one
`parallel_case`), and the top's proof does not look for pulses on clocks and
resets. The gate-level tests run the d4l2 build, the smallest whole design
(401,519 cells), from unknown registers and memories.

The layout, equivalence and gate-level figures are from the RTL of this
release. In release 1.0 the job list of `make equiv-units` was read before
the name of the top was set. The top was left out of it, and its proof
(`make equiv-unit-utm_top`) found no black boxes, so it compared the whole
design (23 min 36 s, 6.4 GB). The build variables are now set ahead of the
includes.

### Coverage

The coverage figures per unit are listed below, from the coverage check of
the last full run of `make ci` on this release. The check merges the runs of
the coverage list (test plan, section 7.1), the unit benches and 59 cases of
the top-level testbench on the measurement, d4l2 and default builds, all on
Verilator. Lines and branches are the points that Verilator counts, and the
bound checkers are left out. The walk's unused eighth state encoding in
`utm_root_walk.sv` is kept out of the count, with its reason beside it.

| Unit | Lines | Branches |
|---|---|---|
| ingress | 319 of 319 (100.0%) | 112 of 112 (100.0%) |
| order | 470 of 470 (100.0%) | 210 of 210 (100.0%) |
| alloc | 398 of 398 (100.0%) | 162 of 162 (100.0%) |
| lcache | 908 of 908 (100.0%) | 340 of 340 (100.0%) |
| axim | 75 of 75 (100.0%) | 46 of 46 (100.0%) |
| level | 137 of 137 (100.0%) | 70 of 70 (100.0%) |
| root | 492 of 492 (100.0%) | 166 of 166 (100.0%) |
| evq | 434 of 434 (100.0%) | 196 of 196 (100.0%) |
| sweep | 125 of 125 (100.0%) | 62 of 62 (100.0%) |
| csr | 432 of 432 (100.0%) | 132 of 132 (100.0%) |
| ram | 23 of 23 (100.0%) | 14 of 14 (100.0%) |
| first_set | 5 of 5 (100.0%) | 2 of 2 (100.0%) |
| reset_sync | 7 of 7 (100.0%) | 2 of 2 (100.0%) |
| pkg | 12 of 12 (100.0%) | 0 of 0 (100.0%) |
| **total** | 3,837 of 3,837 (100.0%) | 1,514 of 1,514 (100.0%) |

All 65 cover-point bins of the top-level testbench were hit, the 13 corner
cases of the requirements among them. LateEventWrites
(`make test-top-measure-late-events`) holds the write responses of event
writes for 4,500 cycles, so that the bin of events 4,096 or more cycles late
is hit. The register bench's test_write_data_first offers write data ahead
of its address, which the cover property `c_w_first` of the register checker
had not seen before.

## Known issues

Targets missed:

- Events within 2 ticks at half the random-handle load: 99.75%, 99.66% and
  99.91% at seeds 1, 2 and 3, against 99.9% (`make test-top-measure-timeliness`,
  over 4,401 to 4,420 events each). The median event is 0.74 ticks late, and
  the latest 2.20, 2.57 and 2.07 ticks. About half of the EXPIREs find their
  block read after the deadline and wait one fill round trip, so a group
  takes about 460 cycles from its deadline to its last event (median),
  longer than the 384-cycle tick, and the late events fall behind the
  heaviest groups (up to 22 blocks). The figures were 95.81%, 77.62% and
  95.69% before group enumeration, and 84.27% at seed 1 in the release
  before that, and the new pop filter of this release left all three
  unchanged. Why the timing repairs of that earlier release took seed 1
  from 95.98% to 84.27% was not found, because group enumeration replaced
  the pop sequencing on which it was measured.
- With all 8 ports saturated by short timers (SaturationTimeliness in
  test-top-measure-expiry-load), and at twice the rated miss throughput
  (ExpiryUnderCommandMisses in test-top-measure-expiry-review), expiry falls
  behind the commands. The lateness bound of the interface specification,
  which grows with the backlog, holds in both. The requirement sets the
  2-tick figure at half load only.
- The leaf cache alone takes 16.9 cycles per miss end to end on all-miss
  traffic in its own test, close to the 16-cycle budget.

Weaknesses found and not fixed:

- The layout of `make pnr` ends with two maximum slew violations, which
  the layout check does not test. Every timing check at both corners
  passes.
- The allocator's a_progress is proved only to depths 16, 12 (with fence
  notices) and 21 (doc/test_plan.rst, section 9). Its bound of 2 x LEVELS + 4
  cycles holds only while the change queue is short, the leaf model of the
  proof may leave all 16 places queued, and the notice rate of the leaf
  cache that would bound the queue has not been shown. a_stash_not_armed is
  proved without early fence clears, and with them was checked to depth 20
  only. The proofs of a_counts, a_root and a_full (alloc_count, 190 s) run
  in `make formal-long`, outside CI, and assume the leaf cache never sends
  more notices than the change queue holds, which the allocator's checker
  asserts in every bench (a_change_room). a_full is proved from every state
  that meets the proved invariants, full heaps among them. A full heap and
  a full stash are reached from reset at steps 34 and 30 by
  `make formal-reach`, which runs outside CI (18 and 6 minutes).
- A START delivered LOST at a fenced block writes its entry to memory so
  that its slot keeps the LOST handle's generation. If that write fails, the
  entry may keep the generation before it. The hardware cannot tell a zeroed
  block from one that was not, so software must zero the block before the
  fence clear (interface specification, sections 12.1 and 12.3), as
  LostStartWriteError of test-top-measure-fence-lost-write does.
- A rule that held the allocator to one HARVEST in flight after a returned
  handover credit raised the 90%-hit throughput (3.42 cycles at seed 1) in
  an earlier release. It was not tried again.
- The window keeps at most one follower of a block in its issue buffer,
  because the leaf cache's retry record covers one handshake after a
  RES_RETRY. The message model's back-to-back form passed its safety and
  progress checks at full size in one run by hand (11.86 million states,
  1,601 s); `make model` runs a reduced instance of it.
- Mutant M70 survives and is waived: it only changes where harvests are
  found, which no unit check measures (`dv/mutants/waivers.csv`).
- The builds with 64 cache lines cannot be made to miss from the ports
  without timers in more than 64 blocks, so the expiry tests that need a
  parked EXPIRE run on the measurement build only, and elsewhere check
  outcomes only. The hit rate of ThroughputHits counts harvest reads as
  misses.
- ERROR_COUNT stays in flip-flops (2,048 bits at 64 owners), because it adds
  whole batches of discarded events at once.
- The first START after ENABLE waits about one memory round trip for the
  first harvest, and its deadline may be fixed up to that long before its
  response (interface specification, section 4.1). A test that times a
  command from a START's latest deadline must allow for it.
- `make ci` took 3,860 s on 8 cores alone on the machine in release 1.0,
  against the half hour aimed at, and 4,478 s in the last run, which shared
  the machine with the layout, the equivalence checks, the gate-level tests
  and the timeliness runs. Alone, its targets took 30,236 s of
  processor time, of which the tests took 14,209 s, the coverage run
  9,087 s and the mutants 5,169 s, so no order of the jobs brings it under
  an hour on 8 cores.
- Coverage runs the unit benches and 59 top-level cases of the
  measurement, d4l2 and default builds on Verilator, not every top-level
  test. The cases left out (performance measurements, long random and
  protocol-model runs, listed in the test plan, section 7.1) would take
  about three to nine hours of processor time under coverage. All of them
  but the timeliness measurement run in `make test` on the simulator with
  the checkers on.

Failing test cases kept in the suite (`dv/known_failures.txt`):

- `make test-top-measure-backpressure-13` (RandomBackpressure at seed 13)
  sees an EXPIRED event written 5,434 cycles after its deadline. The
  lateness bound of the interface specification (section 5.3) allows 5,288
  cycles there: the longest memory answer was 501 cycles (350 and up to 150
  of jitter), three events due earlier were written before it and at most
  one more of its deadline could follow. The leaf produced the event late
  (its fire tick is 1,357 ticks past the deadline at PRESCALE 4). Its block
  and the blocks of the three earlier deadlines were read, evicted dirty and
  read again several times in the four-line cache before their EXPIREs ran,
  each read waiting for the block's write response first, with memory ready
  at 50% and responses back-pressured. The case passes at seeds 1, 11, 12
  and 14.
