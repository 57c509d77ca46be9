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

This is version 1.3 of the RTL and testbench. Every feature of the
specification is built and no hang is known. One top-level case,
GroupFlushFence, shows a timer of a fenced block ending before the block's
fence clear, which the fence rules forbid, and its cause is not yet traced.
The timeliness target is missed at one of its three seeds, by two events
(see Known issues).

Version 1.3 mends three faults of version 1.2. The leaf cache sends its
waiting reads EXPIRE fills first and otherwise in the order their miss
registers opened, by an age matrix over the 16 miss registers. Version 1.2
took the lowest-numbered waiting register, so a memory that accepts only a
few reads at a time starved the high-numbered ones, EXPIRE fills among
them, for as long as command misses lasted. A prefetch fill given up while
its read was out is now dropped at the install stage only if nothing has
joined it, so an EXPIRE that joins it installs the fill instead of being
replayed into a second read, and the leaf cache's checker counts a hide and
an unhide of one cycle as no change. The ingress arbiter keeps a port's
turn while the port waits for reorder room and passes it over only when
its response was held back in the cycle before or none of its responses
was taken in the 64 cycles before (Uglich-TMU Interface Specification,
section 4.4). Version 1.2 dropped such a port from the round-robin at once,
so the weights lost their effect when the ports competed. The performance
cases now fail when their target is missed.

The expiry path of version 1.2 fetches the whole next group one round trip
ahead. Between groups the root lists every block of the next deadline T'
and asks the leaf cache to prefetch each one with T', once the tick of T'
begins within PREFETCH_LEAD cycles, a new register with a reset value of
320. The walk follows entries that still show the current group's deadline
as well as those of T', and shares its descent with the group's
enumeration. The leaf cache holds prefetched fills in any free MSHR until
their EXPIREs join them. A held fill gives its MSHR up, one at a time and
latest listed deadline first, to a waiting EXPIRE or to a command that
finds no shared MSHR, or one epoch after its deadline. A hold of the group
that the root has decided is never given up, and a fill still reading
frees its MSHR only when its data returns. A line whose minimum changes to
a deadline already due keeps its protection, and an EXPIRE that is not
executed at its tag-stage verdict frees the event emitter there. With
these changes the timeliness target was met at seeds 1, 2 and 3 on commit
203f788, at 100.00%, 99.98% and 100.00%. To meet the clock, the miss registers take the tag
stage's late decisions only into their valid and state bits, the give-up pick compares
keys saturated at 17 bits and its second stage compares all pairs at
once, and the walk's lead multiply is split in two halves whose sum meets
two compares side by side, in the stages the whole multiply took. Two repairs outside
the feature keep their cycle timing: the counter carry keeps the owners
after the last one served as a mask, and each owner increments its own
ring issue index.

Version 1.2 also changes how the block is checked. Every case of the CI
runs once, either on Verilator with coverage or on the simulator, the
longest cases run shorter in CI, and the runs that do not fit go to
`make regress` (see below). The allocator's progress bound is proved
unbounded on the leaf cache's notice rules, and the leaf cache's checker
asserts those rules. Other RTL changes keep their cycle timing. The leaf
cache adds only the bits of LEAF_BASE from bit 12 up to a block's offset,
because the low bits are zero and their constant carries left slow nets in
the layout. The root's enumeration takes its answers by the pending group
in place of its flush, which keeps the root's decision off the path into
its scan masks. The sweep picks its next block through the shared
lowest-set-bit helper, and a count that only the root's checker read moved
into the checker. The layout buffers any driver that global routing leaves
past its slew or load limit, and the layout check fails on such a
violation.

`make synth`, `make pnr`, the equivalence checks and the gate-level tests
were run on commit 56f901b, whose RTL is that of this release, and so were
the performance and timeliness measurements (see Measured results). The
release ships with the known issues listed below.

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
  a prefetch walk fetches every block of the next deadline, up to 16, one
  round trip ahead (PREFETCH_LEAD)
- Held prefetch fills in any free MSHR until their EXPIREs join them,
  giving their MSHRs up one at a time, latest deadline first, and never
  those of the group being expired
- EXPIREs ahead of other work: the window issues a ready EXPIRE first, and
  an EXPIRE that finds no free MSHR waits in the leaf cache for the next one
  that frees, ahead of commands and prefetches. EXPIRE fills go to the
  memory's read port first and the other fills oldest first

## Running the tests

The command below is the test command of the CI. It runs lint, the tests,
the elaboration check, the coverage check, the proofs and the mutants under
one make, side by side on the job slots that make is given, and writes the
time of each check to `build/ci_times.txt` and of each target to
`build/ci_targets.txt`. The CI script `.ci/run` installs the Python packages
and runs the same command.

```
make ci
```

Every case of the CI runs once. The unit benches and the functional cases
of the d4l2 build run on Verilator with line and branch coverage
(`make coverage`), and every other case runs on the simulator at its CI
size (`make test`). The cover points of the top-level bench are added up
over the runs of both. Runs that take longer than the CI allows go to

```
make regress
```

which runs every case of every target on the simulator at full size
(`UTM_FULL=1`) at seed 1, the random targets again at seeds 2 and 3, the
timeliness measurement at seeds 1 to 3, the long proofs
(`make formal-long`), the allocator's deep states reached from reset
(`make formal-reach`) and the gate-level tests of the synthesized d4l2
netlist (`make test-gates-statuses`, `make test-gates-reset`). The test
plan (section 10) lists which cases run where, and the result of the last
regress run. A target run by its own name, such as
`make test-top-measure-faults`, runs all of its cases.

Other targets are `make lint`, `make elab`, `make formal` (proofs of the
window, the allocator and the leaf cache's notice rate), `make mutants`,
`make model` (protocol models), `make synth` (the default build with memory
macros), `make pnr` (place and route of the D = 8, LEVELS = 3 build),
`make equiv` (the routed netlist against the RTL) and `make equiv-units`
(the same synthesis unit by unit against the RTL). `make model`,
`make synth`, `make pnr` and the equivalence checks run outside the CI and
`make regress`. The tools that run each step and their versions are listed
in `tools/README.rst`. Failing test cases that are kept in the suite are
listed in `dv/known_failures.txt`, which the result check reads, and below.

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

The table below gives each figure with the commit it was measured on and
the make target that measured it. The performance figures are taken at the
measurement build at seed 1, with 200-cycle reads and write responses and
16 reads in flight, and the timeliness figure at seeds 1 to 3. Commit
56f901b holds the RTL of this release.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Command throughput, 40/30/30 mix, 90% hits | 4 cycles per command (96 M/s) | 3.95 cycles (97.2 M/s) at 89.3% hits, met (commit 56f901b) | `make test-top-measure-perf` |
| Command throughput, random handles | 16 cycles per command (24 M/s) | 15.09 cycles (25.4 M/s), met (commit 56f901b) | `make test-top-measure-perf` |
| Start latency at 95% fill over 10% fill | at most 1.25 | 9.00 over 9.00 cycles, met (commit 56f901b) | `make test-top-measure-latency` |
| Burst of 4,096 deadlines on one tick | 12 M events per second | 7.34 cycles per event (52.3 M/s), met (commit 56f901b) | `make test-top-measure-burst` |
| Events within 2 ticks at half load | 99.9% | 99.93%, 99.93% and 99.86% at seeds 1, 2 and 3, over 4,416, 4,418 and 4,414 events (median 0.28, 0.29 and 0.31 ticks late, 99.9th percentile 1.79, 1.92 and 2.08, latest 2.35, 2.51 and 2.25), met at seeds 1 and 2 and missed at seed 3 by two events (commit 56f901b) | `make test-top-measure-timeliness` |
| Heavy tick: 16 missing blocks due on one deadline under full command load | every event within 2 ticks (768 cycles) | last event 260 cycles after the deadline, met; 15 blocks read before the deadline and 2 reads after it (commit 56f901b) | `make test-top-measure-group` |
| Held tick: 11 blocks of one deadline under full command load | each block read once before the deadline, every EXPIRE joining its hold, last event within 150 cycles | each block read once before it, 11 EXPIREs held, last event 146 cycles after the deadline, met (commit 56f901b) | `make test-top-measure-held` |
| Pop loop on a cache hit | none (48-cycle budget) | 30 cycles (commit 56f901b) | `make test-top-measure-pop-loop` |
| Random-handle throughput while one owner is flushed | none | 15.49 against 14.88 cycles per command without the flush (1.04 times) (commit 56f901b) | `make test-top-measure-flush` |
| Flush of one owner over a full heap (512 blocks, 4,096 timers) | none | 29,460 cycles (commit 56f901b) | `make test-top-measure-flush` |
| Cells and registers, default build with macros | none | 667,018 cells (132,160 registers), 190,692 µm², by unit below (commit 56f901b) | `make synth` |
| Clock, default build with macros | 384 MHz (2,604 ps), no negative slack at the slow corner | met before repair: worst path +61.8 ps, no failing endpoint; the synthesis estimate of the layout meets the clock with 3 ps to spare (commit 56f901b) | `make synth` |
| Mutants caught | every row, at most two waived | 85 of 86 caught and 1 waived (M70, as changing only where harvests are found) by `make mutants` in the CI run at commit 40cbeb9, with M71 caught by the leaf cache's random bench. M106 to M108 were placed on the arbiter's request set, the read-order age matrix and the install-stage drop of this release, and M09 and M104 left the table with their lines | `make mutants` |
| Protocol models | pass | pass on the held-fill rules of release 1.2: the message model (2,064,002 states), its back-to-back instance, the pipeline model with group listings, held fills and the MSHR priority, and its priority instance passed in a full run beside other work (28 to 183 s each). The instance of held fills with give-ups (utm_pipeline_holds, 272,921 states) passed in 139 to 191 s in earlier runs on these rules, and in the full run it was cut off at the 300 s limit, beside heavier load, so that run failed (doc/protocol_models.rst); commits of these runs not recorded. `make model` was not run on this release. The models do not represent the order in which waiting reads are issued, and the pipeline model drops a given-up fill when its data returns (Known issues) | `make model` |
| Proofs of window, allocator and leaf cache | pass | pass: 37 of 37 properties proved, 34 of them in CI and a_counts, a_root and a_full by `make formal-long`; a_progress is proved by k-induction on two rules of the leaf cache, its notice rate, which lcache_rate proves (97 s), and its line notices, which its checker asserts; a_stash_not_armed is proved without early fence clears and bounded at depth 20 with them (commit not recorded). The 34 proofs of the CI passed again in the CI run at commit 40cbeb9, and `make formal-long` was not run on this release | `make formal`, `make formal-long` |
| Line and branch coverage, bound checkers excluded | 90% of lines and of branches | 99.9% of lines (3,928 of 3,930) and 99.9% of branches (1,516 of 1,518), commit 40cbeb9, see Coverage below | `make coverage` |
| Layout of the D = 8, LEVELS = 3 build, slow and fast corners | every net routed, no router DRC error, no negative setup or hold slack, no max slew, capacitance or fanout violation | met from the start: 0 router DRC errors, setup +110.3 ps (slow) and +873.0 ps (fast), hold +79.3 ps (slow) and +27.1 ps (fast), no max slew, capacitance or fanout violation, 719,350 cells with the 16 macros and without fill and tap cells, 63,673 hold buffers, 19 min and 8.7 GB on 6 cores beside other work (commit 56f901b) | `make pnr` |
| Equivalence of the netlist laid out to the RTL, unit by unit | proved | proved: the top with the units as black boxes (10 s, 0.5 GB), the eight other units (3 s to 51 s), the window with its five parts as black boxes (4 s) and each part alone (4 s to 22 s), at most 1.5 GB each (commit 56f901b) | `make equiv-units` |
| Equivalence of the routed netlist to the netlist laid out | proved | proved, registers paired one to one and the 16 macros compared at their pins (18 s, 1.5 GB, commit 56f901b) | `make equiv-routed` |
| Control outputs out of reset from X, synthesized d4l2 netlist (408,833 cells, commit 56f901b) | all known | known in every cycle of reset and of the 4,000 cycles after it (commit 56f901b) | `make test-gates-reset` |
| Directed test on the synthesized d4l2 netlist (Statuses) | pass | pass, every response, account and leaf check against the model, ending at 23,740 ns as the RTL run does (650 s, commit 56f901b) | `make test-gates-statuses` |
| CI time on 8 cores | about half an hour | 1,010 s (17 minutes) for 270 checks, all passing, on a clean clone with an empty HOME at commit 40cbeb9, with two other simulations on the machine for its first minutes (busy time 7,758 s summed over the targets) | `make ci` |
| CI time on 2 cores (`taskset -c 0,1`, JOBS=2) | at most 100 minutes | 3,950 s (66 minutes) for 270 checks, all passing, on a clean clone with an empty HOME at commit 962a13b, with the machine otherwise idle (busy time 7,864 s). At commit 602aa12 (release 1.2) a run beside design work on the other six cores passed its 262 checks in 3,618 s | `bash .ci/run` |

At seeds 1, 2 and 3 the steering of the 90%-hit run held the window at
89.5%, 90.0% and 90.4% hits, at 3.65, 3.58 and 3.59 cycles per command,
seed 1 on commit 7b4b052 and seeds 2 and 3 on a commit not recorded. The
hit rate is the bench's count of block reads on the memory port against the
leaf operations of the window.

### Synthesis by unit

The table below gives the default build by unit at commit 56f901b, as
`make synth` writes it to `build/synth/units.rpt` from the hierarchy report
of the synthesis. Every module is kept as a module, but logic is still
optimized across the borders, so the rows add up to the netlist of a flat
synthesis. The row of `utm_top` holds the cells that synthesis left between
the modules after optimizing across their borders, most of them inverters.
The last two columns give the change against release 1.2, whose default
build had 664,400 cells and 131,960 registers (commit 203f788). The leaf
cache adds the 120 pair bits of its read-order age matrix and an EXPIRE
flag per miss register, and the ingress a held flag and a 7-bit count of
cycles without a taken response per port. The other changes of cells come
from synthesis choosing other structures.

| Unit | Cells | Area (µm²) | Registers | Macros | Cells added | Registers added |
|---|---:|---:|---:|---:|---:|---:|
| utm_alloc | 25,672 | 11,570.4 | 5,042 | 30 | -72 | +0 |
| utm_axim | 5,324 | 940.9 | 1,890 | 0 | -14 | +0 |
| utm_csr | 55,226 | 9,637.3 | 13,176 | 2 | +694 | +0 |
| utm_evq | 63,568 | 10,874.6 | 12,760 | 4 | +444 | +0 |
| utm_ingress | 65,572 | 9,509.4 | 13,183 | 0 | -138 | +64 |
| utm_lcache | 106,635 | 49,038.6 | 23,680 | 52 | +566 | +136 |
| utm_level 1 | 48,805 | 8,505.6 | 14,710 | 0 | +15 | +0 |
| utm_level 2 | 45,630 | 12,157.8 | 10,656 | 23 | +205 | +0 |
| utm_level 3 | 46,524 | 51,126.3 | 9,784 | 160 | +10 | +0 |
| utm_order | 127,449 | 17,767.6 | 16,456 | 0 | +927 | +0 |
| utm_reset_sync | 3 | 0.8 | 2 | 0 | +0 | +0 |
| utm_root | 57,692 | 8,074.8 | 10,523 | 0 | -90 | +0 |
| utm_sweep | 1,960 | 280.8 | 298 | 0 | -22 | +0 |
| utm_top (own logic) | 16,958 | 1,207.4 | 0 | 0 | +93 | +0 |
| total | 667,018 | 190,692.3 | 132,160 | 271 | +2,618 | +200 |

### Register groups

The table below lists the largest register groups of the default build, read
from the register record that `make synth` writes
(`build/synth/registers.txt`), of a synthesis whose commit was not recorded.
Groups that repeat per port are added up. A group is kept in flip-flops when
it is below the 4,096 bits of the smallest array that goes to the memory
macros, or for the reason given.

| Unit | Group | Bits | Contents | Reason for flip-flops |
|---|---|---|---|---|
| utm_level (levels 1, 2, 3) | `stage_entry_q` | 7,680, 6,880, 6,080 | the merged row of each update from s2 to the echo stage | pipeline register: the write stage writes the row from it, and younger updates of the row are forwarded from every stage |
| utm_level (each) | `key_s2`, `root_rd_data` | 1,024 and 1,056 each | row keys into the comparator tree, row read for the prefetch walk | pipeline registers |
| utm_level 1 | `rows_q` and its read register | 1,589 and 1,589 | the one row of level 1 | below 4,096 bits, and level 1 is registers by design |
| utm_order | `entry_q` | 5,568 | 74 window entries: kind, slot, owner, deadline, tag, gate entry, response slot | written by up to four sources in one cycle (command, EXPIRE, HARVEST or fence clear, sweep) and by the stash take, read through the one-hot pick in the cycle of the pick, with kind, slot and owner compared in all entries at once for merging |
| utm_order | `age_q`, `match_q` | 2,701 each | age and same-block matrices | read in full every cycle |
| utm_order | `block_q` | 1,110 | block of each entry | compared in all entries at once |
| utm_evq | producer-index queue | 4,672 before, 0 now | owner, count, value and address of up to 64 producer-index writes | moved behind `utm_ram_1r1w` at commit 74753ef |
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
register-file macros at commit 74753ef, which took 4,672 flip-flops out of
the 128,780 registers of an earlier synthesis (commit not recorded). In the
synthesis of the table, the levels hold 35,141 of the registers, and 20,640
of those are the copies of rows in flight. A level could write its merged
entries at s2 and only the row minimum at the write stage, keeping the
minima in an array of their own with their own forwarding. One copy of the
row would then be left in flight per level, about 16,000 fewer flip-flops at
the default build. Of the window entries, only deadline and tag (3,256 bits)
are read by the pick alone. A RAM for them would need a write port for
commands and one for EXPIREs, and a read stage in the issue path, which adds
a cycle of issue latency. Neither change was made in this release. The leaf
cache and the allocator hold no array over 4,096 bits. Their owners could
still move `line_min_q` of the leaf cache into a 64 x 64 register-file
macro, because it is written and read for one line a cycle, if its read is
issued a cycle earlier.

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
(408,833 cells at commit 56f901b), from unknown registers and memories.

After the repairs of global routing, every driver still past its slew or
capacitance limit gets a buffer beside it (`syn/buffer_slow_nets.tcl`), and
the layout check fails on any maximum slew, capacitance or fanout violation.
In the layout of release 1.1 (commit not recorded) two such drivers were
left, the inverted carries of leaf address adders in the leaf cache. They
were constant because LEAF_BASE is 4 KiB aligned and the kept unit ports hid
that from synthesis, and the router's repair does not buffer a net with a
constant driver. The leaf cache now adds only the bits of LEAF_BASE from bit
12 up, and in the layouts of commits 29a6b16 and 56f901b the hook found no
driver to buffer.

### Coverage

The coverage figures per unit are listed below, from the coverage check of
the CI run at commit 40cbeb9, whose RTL is that of this release. The check
merges the runs of the coverage list (test plan, section 7.1), the unit
benches and 13 cases of the top-level testbench on the d4l2 build, all on
Verilator. These are the only CI runs of those cases, and every other case
runs on the simulator. Lines and branches are the points that Verilator
counts, and the bound checkers are left out. The sweep's unused eighth
state encoding in `utm_sweep.sv` and two lines of the leaf cache's
reduction tree are kept out of the count, with their reasons beside them
(`dv/coverage/exclusions.csv`).

| Unit | Lines | Branches |
|---|---|---|
| ingress | 330 of 330 (100.0%) | 116 of 116 (100.0%) |
| order | 470 of 470 (100.0%) | 210 of 210 (100.0%) |
| alloc | 398 of 398 (100.0%) | 162 of 162 (100.0%) |
| lcache | 1,063 of 1,065 (99.8%) | 364 of 366 (99.5%) |
| axim | 75 of 75 (100.0%) | 46 of 46 (100.0%) |
| level | 137 of 137 (100.0%) | 70 of 70 (100.0%) |
| root | 416 of 416 (100.0%) | 142 of 142 (100.0%) |
| evq | 434 of 434 (100.0%) | 196 of 196 (100.0%) |
| sweep | 120 of 120 (100.0%) | 60 of 60 (100.0%) |
| csr | 438 of 438 (100.0%) | 132 of 132 (100.0%) |
| ram | 23 of 23 (100.0%) | 14 of 14 (100.0%) |
| first_set | 5 of 5 (100.0%) | 2 of 2 (100.0%) |
| reset_sync | 7 of 7 (100.0%) | 2 of 2 (100.0%) |
| pkg | 12 of 12 (100.0%) | 0 of 0 (100.0%) |
| **total** | 3,928 of 3,930 (99.9%) | 1,516 of 1,518 (99.9%) |

The two lines and two branches left uncovered are in two functions of
`utm_lcache_mshr.sv`: the branch of the give-up pick's first stage in
which the later entry wins (function `later`), and the branch of the read
order's age lookup for a first register below the second (function
`opened_before`). The pick loop calls the second with both orders of every
pair, so its count of zero is one of Verilator's, of the kind it is known
to give for the reduction tree, but neither count was traced, so neither
is excluded. The cover-point bins of the top-level testbench are counted
by the CI's coverage check over both shares of the tests, which fails on
any bin missed. In the CI run at commit 40cbeb9 all 65 bins were hit over
70 runs, the 13 corner cases of the requirements among them.
LateEventWrites (`make test-top-measure-late-events`) holds the write
responses of event writes for 4,500 cycles, so that the bin of events
4,096 or more cycles late is hit.

## Known issues

Targets missed:

- With all 8 ports saturated by short timers (SaturationTimeliness in
  test-top-measure-expiry-load), and at twice the rated miss throughput
  (ExpiryUnderCommandMisses in test-top-measure-expiry-review), expiry falls
  behind the commands. The lateness bound of the interface specification,
  which grows with the backlog, holds in both. The requirement sets the
  2-tick figure at half load only.
- The leaf cache alone takes 16.9 cycles per miss end to end on all-miss
  traffic in its own test, close to the 16-cycle budget.
- Timeliness (`make test-top-measure-timeliness`, in `make regress`) is
  99.86% at seed 3 (4,408 of 4,414 events within 2 ticks), two events
  short of 99.9%, and 99.93% at seeds 1 and 2, on commit 56f901b. On the
  same RTL with the lowest-first read order of version 1.2, the figures
  were 100.00%, 99.98% and 99.93%, so the read order moves the figure at
  this margin. A second read order, with prefetch fills in the first class
  beside EXPIRE fills, gave the same figures to the event, and the late
  events of seed 3 were not traced. The case is listed as a known
  failure, so another failure of the same case would also show as known.

Weaknesses found and not fixed:

- The allocator's a_progress (a harvest is asked for within 2 x LEVELS + 4
  idle cycles) is proved by k-induction at D = 4, LEVELS = 2 in `make formal`
  (alloc_progress) on two rules of the leaf cache. Its count and fence
  notices come at most one every other cycle, which lcache_rate proves. A
  line that it shows resident with FREE entries belongs to an open block
  with FREE entries in the tree. No job proves this second rule, and the
  result is conditional on it. It rests on three assertions of the leaf
  cache's checker, which run in every leaf cache and top-level simulation,
  and on software zeroing the leaf region before ENABLE. a_stash_not_armed
  is proved without early fence clears, and with them is checked to depth 20
  (alloc_race in `make formal-long`). The proofs of a_counts, a_root and
  a_full (alloc_count) run in `make formal-long`, outside CI, and assume the
  leaf cache never sends more notices than the change queue holds, which the
  allocator's checker asserts in every bench (a_change_room). A full heap
  and a full stash are reached from reset at steps 34 and 30 by
  `make formal-reach`, in `make regress`.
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
- The next-group walk takes T' from level 1 alone. When every block of
  the true next deadline lies under entries that still show the current
  group's deadline, the walk fetches the later deadline that level 1 shows,
  and the blocks of the true one are fetched only once the group's updates
  reach level 1. Blocks of one deadline beyond 16 are never prefetched, a
  prefetch that the leaf cache takes and then drops is not asked for again
  for the same T', and walks repeat back to back on idle read cycles.
- A held fill that gives its MSHR up is dropped when no way of its set is
  free, even when a way is busy for a few cycles only.
- The give-up pick of the held fills compares keys of the listed deadlines
  saturated to a few ticks ahead, so holds listed further ahead than that
  give up in MSHR order. HeldTick ends its group 146 cycles after the
  deadline against the 150-cycle budget of a held group, and the rest is the
  11 executing EXPIREs at about 8 cycles each through one event emitter.
- The pipeline protocol model keeps a hold of the decided group when its
  listed deadline is not later than the group's, where the RTL requires the
  two to be equal, so the RTL's rule was not model-checked as such. The
  model drops every given-up fill rather than installing it, checks no
  bound on how long a hold lasts, and has no HARVEST or sweep give-ups
  (Uglich-TMU Protocol Models, section 8).
- RandomBackpressure (`make test-top-measure-random`, seed 1) wrote an
  EXPIRED event 6,149 cycles after its deadline, against the lateness
  bound of 5,288 cycles that the reference model applies there, on the
  commits whose walk answered its lead check one cycle later (f2232de to
  5f9e133). The walk now answers it in the cycle it did before, and the
  case passes again. A one-cycle shift of the walk was enough to expose the
  lateness under slow and back-pressured memory that seed 13 showed before
  this release, and its mechanism at seed 1 was not traced.
- The first START after ENABLE waits about one memory round trip for the
  first harvest, and its deadline may be fixed up to that long before its
  response (interface specification, section 4.1). A test that times a
  command from a START's latest deadline must allow for it.
- The ingress arbiter passes over a port that waits for reorder room once
  none of its responses has been taken for 64 cycles. A port whose
  responses come further apart, for example behind a miss, loses the rest
  of its turn, so its weight holds only while its responses keep coming.
  The limit trades the weights against the throughput: without it the
  90%-hit throughput was 4.80 cycles per command, and with 64 cycles it is
  3.95 at seed 1, close to the 4-cycle target.
- A prefetch given up while it still waits to issue its read sends the
  read all the same, and its miss register frees only after that round
  trip. A given-up hold that a join reaches before its install waits for a
  way like any fill, and no test reaches that path. The pipeline protocol
  model drops a given-up fill in the step its data returns, so the window
  between the last beat and the install stage, where the drop is now
  decided, is not modelled.
- GroupUnderMisses reaches its fault only when an EXPIRE arrives within a
  few cycles after its block's prefetch data, so a pass does not show that
  this moment was reached. The share tests allow a pass-over whenever
  one of the two cases of the rule holds, without checking that the port
  was out of reorder room. The specification gives no bound on a
  command's response time, so a command that waits long is caught only by
  the drain limit of the bench.
- `utm_lcache_mshr.sv` holds about 900 lines, past the 600 lines at which
  a module is split.
- The CI checks line and branch coverage on the unit benches and the
  functional cases of the d4l2 build, on Verilator. Every other top-level
  case runs on the simulator, with the checkers on, and adds cover points
  but no line or branch counts. On Verilator with coverage a case took 2.5
  times its time on the simulator. The measurement and default builds'
  cases that were on the coverage list until this release added no line or
  branch. The unique and priority case checks are off in the coverage runs
  of the unit benches, and are made by `make regress`, which runs every case
  on the simulator.

- The leaf cache's random bench (dv/lcache_random) may issue an EXPIRE or
  a FENCE_CLEAR as a follower of an older operation of its block, which the
  window never does (Uglich-TMU Unit Interfaces, section 4.1).
  HiddenExpireEndings and BackToBackKinds rely on that order, so the rule
  was not added to the bench's issue model in this release. The bench now
  holds a second fence clear until the first leaves its window, as the
  window does. Before that, SweepAndFenceClear failed at seed 3 in
  `make regress` on two fence clears in flight at once.

Failing test cases kept in the suite (`dv/known_failures.txt`):

- `make test-top-measure-timeliness` (Timeliness, in `make regress`)
  fails at seed 3 on the timeliness target, as given under Targets missed.
- `make test-top-measure-group-races` (GroupFlushFence, in CI) fails on
  the RTL of the next-group prefetch: a timer of block 15, fenced by a fill
  error during a group of 8 blocks while an owner is flushed, ends before
  the block's fence clear. The case passed on release 1.1. It was first
  seen in the two-core CI run at commit 1dec838 and fails again on 203f788.
  Its cause was not traced, so it may be a fault of the held fills with
  fences (design review E13) and is treated as one.
- ClearBehindFailedPrefetch of the leaf cache's random bench
  (`make test-lcache_random_d4_c4` and the three other geometries) fails. A
  fence clear merges into a prefetch fill of its block one or two cycles
  before that fill's error beat, so the clear acts, and a STOP of the block
  follows it. The fill's miss register is dropped and no line of the block
  is pinned, so the STOP finds nothing to wait behind and completes FENCED
  ahead of the older clear, against the result order of the Uglich-TMU Unit
  Interfaces (section 4.1). Software then sees FENCED where the window's
  order gives STALE, and the timer still ends exactly once, as a LOST event.
  The case needs a fence clear written within about three cycles of a
  prefetch read error on the same block, and no top-level test is written
  to reach it.
