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
  prefetch, and a 16-entry writeback buffer
- 64-entry ordering window with per-block order and restart coalescing
- Slot stash filled by STOPs that hand their slot over, and by harvests of
  resident blocks first, over a free-count tree
- Events in nondecreasing deadline order, and each START ends in exactly one
  event or one successful STOP
- AXI4 memory master (512-bit data, 40-bit address) and AXI4-Lite registers

- Fencing of a leaf block on a fill or writeback error, FENCED answers, LOST
  events and fence clear through a held window entry
- Error handling of event rings (owner disabled, events discarded and
  counted, quota returned), an error log, an error interrupt and per-owner
  START, STOP, EXPIRE and ERROR counters
- Owner flush and minimum rebuild walks that run beside live traffic
- A prefetch walk of the root that fills the blocks due next, and overlapped
  pops of one deadline

## Running the tests

The command below runs lint, every test, the elaboration check and the
mutant runs. The CI script `.ci/run` installs the Python packages and runs the
same command.

```
make ci
```

Other targets are `make lint`, `make test`, `make elab`, `make mutants`,
`make model` (protocol models), `make formal` (bounded proofs of the window
and the allocator), `make synth` (the default build with memory macros) and
`make pnr` (place and route of the D = 8, LEVELS = 3 build). The tools that
run each step and their versions are listed in `tools/README.rst`. Failing
test cases that are kept in the suite are listed in
`dv/known_failures.txt`, which the result check reads, and below.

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
200-cycle reads and write responses and 16 reads in flight.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Command throughput, 40/30/30 mix, 90% hits | 4 cycles per command (96 M/s) | 4.10 cycles (93.7 M/s) at 87.9% hits, missed | `make test-top-measure-perf` |
| Command throughput, random handles | 16 cycles per command (24 M/s) | 13.58 cycles (28.3 M/s), met | `make test-top-measure-perf` |
| Start latency at 95% fill over 10% fill | at most 1.25 | 9.00 over 9.00 cycles, met | `make test-top-measure-burst` |
| Burst of 4,096 deadlines on one tick | 12 M events per second | 10.94 cycles per event (35.1 M/s), met | `make test-top-measure-burst` |
| Events within 2 ticks at half load | 99.9% | 1.21% (median 49.4 ticks late), missed | `make test-top-measure-perf` |
| Pop loop on a cache hit | none (48-cycle budget) | 30 cycles | `make test-top-measure-pop-loop` |
| Random-handle throughput while one owner is flushed | none | 15.94 against 14.30 cycles per command without the flush (1.11 times) | `make test-top-measure-flush` |
| Flush of one owner over a full heap (512 blocks, 4,096 timers) | none | 29,464 cycles | `make test-top-measure-flush` |
| Cells and area, default build with macros | none | 613,591 cells (129,677 registers), 182,760 µm² | `make synth` |
| Clock, default build with macros | 384 MHz (2,604 ps) | met by the synthesis layout estimate with 35 ps to spare; -144 ps worst path before repair, in the window's dependency and issue logic (-192 ps before this release's repairs of the event queue, levels and root) | `make synth` |
| Mutants caught | every row, at most two waived | 41 of 42 caught, 1 waived as equivalent (M33) | `make mutants` |
| Protocol models | pass | pass: 2,036,487 and 144,245 states | `make model` |
| Bounded proofs of window and allocator | pass | pass at depths 10, 16 and 12 (allocator with fence notices) | `make formal` |
| Layout of the D = 8, LEVELS = 3 build | routed, no DRC, no negative slack | 302,098 cells routed, 0 router DRC errors, setup +315 ps, hold -4.9 ps at 16 endpoints, missed (run before the error, sweep and prefetch logic was added) | `make pnr` |

At seeds 2 and 3 the throughput at 90% hits was 4.10 and 4.30 cycles per
command. `make synth`, `make pnr`, `make model` and `make formal` run outside
CI. `make pnr` lays out the whole design at the reduced D = 8, LEVELS = 3
geometry with the slow and fast corners, from one configuration and SDC in
`syn/`.

## Known issues

Targets missed:

- Command throughput at 90% hits is 4.10, 4.10 and 4.30 cycles per command at
  seeds 1 to 3 (ThroughputHits), at 87.9% to 88.9% hits. Two attempts were
  made. STOPs that hand their slot to the stash keep the stash full, where it
  was empty in most cycles before (4.89 cycles). The remaining cycles go to
  the leaf cache's every-other-cycle slot, to operations behind an issued or
  parked operation of their block, and to STARTs on handed-over slots whose
  block has left the 4-block cache (Uglich-TMU Top-Level Test Plan, section
  4). Without handover the same build gives 3.85, 5.63 and 5.48 cycles.
- Events within 2 ticks at half the random-handle load: 1.21%, median 49.4
  ticks late. Two attempts were made. The prefetch walk with overlapped pops
  of one deadline brought the median from 235 ticks to 46 and the pop loop on
  a hit to 30 cycles, but 447 of 592 EXPIREs still miss the 4-block cache,
  which random command traffic shares. Holding prefetched fills in their miss
  registers until an EXPIRE joins them reached 1.71% and broke
  FlushUnderTraffic, so it is not in.
- The layout build missed hold by 4.9 ps at 16 endpoints after routing, with
  setup met by 315 ps and no router DRC error. Two attempts were made. It has
  not been run again on this release.
- Synthesis of the default build shows a -144 ps worst path before repair,
  about 500 failing endpoints before repair, most in the window (free-entry
  search, dependency matrix, and the leaf cache's late operation ready, which
  enables about 300 window registers), and some in the root's prefetch
  record, which the layout estimate closes by buffering. A repair of the
  window (free entries chosen a cycle ahead, a registered stash head and a
  two-entry issue buffer) cleared the window's paths, but with it the
  half-load timeliness run of test-top-measure-perf never ended, so it is not
  in.
- The leaf cache alone takes 16.9 cycles per miss end to end on all-miss
  traffic in its own test, close to the 16-cycle budget.

Weaknesses found and not fixed:

- With all 64 pop-gate entries held by parked inserts, a START of duration 0
  accepted just before a tick waits at ingress for a gate entry, and its
  event can follow the events of a later deadline (Uglich-TMU Design Review
  Record, R23). The same wait holds back every port behind it, STOPs
  included.
- No test forces a fence that falls between a fence clear's window entry and
  the allocator's drop of the block's stash slots (R25), nor a timer of
  deadline T written into a block after its EXPIRE of T (R21).
- The protocol models do not include the STOP that hands a slot to the
  allocator, the 16-cycle hold of a line after its last parked replay, or
  overlapped pops. The new pop rule has no formal proof.
- The window and allocator proofs are bounded (depths 10, 16 and 12). The
  allocator proof with fence notices runs only at depth 12. Coverage and the
  proofs are not yet part of CI.
- Fault tests force the order of a late fence from the ports, but the block
  chooses each START's slot, so a START in the fenced block is not certain at
  every seed. Fault and sweep tests run on the measurement, d4l2, default
  and d64l3 builds, and tests that need a forced eviction on the measurement
  build only.
- The quiescence check of memory lets up to CACHE_BLOCKS blocks differ,
  because they may still be cached.
- Verilator runs only the d4l2 top-level tests and one sweep target.
- A prefetch that the leaf cache cannot take holds the walk, so its later
  candidates go stale, and a walk that crosses a tick uses a horizon one tick
  short for its later rows.
- The owner counters cost about 8,200 registers at 64 owners.
- The equivalence check of the routed netlist and the gate-level simulation
  were not run.
- In one full run under load, the simulator went on running after every
  test of mutant M36 (test-evq_d8_o5) had finished and failed, printing a
  checker error every cycle, until it was stopped by hand. Run alone, the same
  mutant ended in about a minute. The cause was not found. If it happens in
  CI, the mutant counts as not caught when the wall-clock limit ends it.

- A START whose leaf write meets a fenced block is delivered as a LOST
  event, but its slot keeps the generation before the LOST one in memory. A
  fence clear frees the slot with that generation, and the next harvest hands
  the slot out again with the LOST timer's generation, so the LOST handle
  names a new timer. Stepping every RESERVED entry at the clear fixes this
  but skips a generation on slots that were only dropped from the stash,
  against the handle rule of the interface specification (section 3.4), and
  fails FenceReserved of test-top-measure-faults, so it is not in.

The leaf-cache test case `test_lost_start_generation` (targets
test-lcache_d8_c4, test-lcache_d4_c4, test-lcache_d32_c64 and
test-lcache_d64_c64) is listed in `dv/known_failures.txt` for the first
item above.
