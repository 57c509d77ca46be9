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
 |  order window  |                     +-------+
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

The features below are specified in `doc/interface.rst` and not implemented
in this release: fencing of blocks on memory errors with LOST events and
fence clear, error handling of event rings, the error log and the per-owner
counters, owner flush and rebuild (sweep), and the prefetch walk of the root.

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
performance figures are taken at the measurement build.

| Figure                                   | Target                      | Result                                   | Make target                    |
|------------------------------------------|-----------------------------|------------------------------------------|--------------------------------|
| Command throughput, 40/30/30 mix, 90% hits | 4 cycles per command (96 M/s) | 4.10 cycles (93.7 M/s) at 87.9% hits, missed | `make test-top-measure-perf` |
| Command throughput, random handles       | 16 cycles per command (24 M/s) | 13.58 cycles (28.3 M/s), met           | `make test-top-measure-perf`   |
| Start latency at 95% fill over 10% fill  | at most 1.25                | 9.00 over 9.00 cycles, met               | `make test-top-measure-burst`  |
| Burst of 4,096 deadlines on one tick     | 12 M events per second      | 31.25 cycles per event (12.3 M/s), met   | `make test-top-measure-burst`  |
| Events within 2 ticks at half load       | 99.9%                       | 0.0% (median 267 ticks late), missed     | `make test-top-measure-perf`   |
| Cells and area, default build with macros | none                       | 464,805 cells (104,449 registers), 160,171 µm² | `make synth`             |
| Clock, default build with macros         | 384 MHz (2,604 ps)          | met by the synthesis layout estimate with 45 ps to spare; -530 ps worst path before repair | `make synth` |
| Mutants caught                           | 30 of 30                    | 30 of 30                                 | `make mutants`                 |
| Protocol models                          | pass                        | pass: 8,459,781 and 144,245 states       | `make model`                   |
| Bounded proofs of window and allocator   | pass                        | pass at depths 10 and 16                 | `make formal`                  |
| Layout of the D = 8, LEVELS = 3 build    | routed, no DRC, no negative slack | 302,098 cells routed, 0 router DRC errors, setup +315 ps, hold -4.9 ps at 16 endpoints, missed | `make pnr` |

The performance figures were measured at seed 1 with 200-cycle reads and
write responses and 16 reads in flight. `make synth` and `make pnr` run
outside CI, and so do `make model` and `make formal`. `make pnr` lays out
the whole design at the reduced D = 8, LEVELS = 3 geometry with the slow and
fast corners, from one configuration and SDC in `syn/`.

## Known issues

Features not implemented in this release, all specified in
`doc/interface.rst`:

- Fencing of a block on a fill or writeback error, FENCED statuses, LOST
  events and fence clear. Memory error responses are recorded by the leaf
  cache and the event queue and otherwise ignored.
- Error handling of event rings (disable, discard, ERROR_COUNT, quota
  return), the error log, IRQ_STATUS and `irq_error`, and the per-owner
  START, STOP, EXPIRE and ERROR counters, which read as zero.
- Owner flush and rebuild (SWEEP_CTRL, SWEEP_STATUS). The rules for a flush
  that drains the owner's buffered events first, and for fence clear turning
  RESERVED entries FREE, are in the specification only.
- The prefetch walk of the root. The leaf cache takes prefetch requests and
  protects prefetched lines, but nothing issues them.

Targets missed:

- Command throughput at 90% hits is 4.10, 4.10 and 4.30 cycles per command at
  seeds 1 to 3 (ThroughputHits), at 87.9%, 88.9% and 86.6% hits. STOPs hand
  their slots to the stash, which stays full, so a START takes a slot handed
  over about 16 STARTs earlier and often finds its block evicted from the
  4-block cache. The rest of the cycles go to operations waiting behind an
  issued or parked operation of their block and to the leaf cache's
  every-other-cycle slot (Uglich-TMU Top-Level Test Plan, section 4.4).
- Events within 2 ticks at half the random-handle load: 0.0%. Without the
  prefetch walk nearly every EXPIRE misses the 4-block cache, so the pop loop
  takes about 230 cycles per event and the backlog grows.
- The layout build misses hold by 4.9 ps at 16 endpoints after routing, with
  setup met by 315 ps and no router DRC error. Two attempts were made: hold
  repair to zero slack left 125 endpoints 7.0 ps short, and a 30 ps hold
  margin left 16 endpoints 4.9 ps short. The clock skew after the tree is
  about 150 ps.
- The leaf cache alone takes 16.9 cycles per miss end to end on all-miss
  traffic in its own test (15.8 between the first and last completion), close
  to the 16-cycle budget.

Weaknesses found and not fixed:

- The protocol models do not include the STOP that hands a slot to the
  allocator, nor the 16-cycle hold of a line after its last parked replay.
- Under random handles a START on a handed-over slot usually misses, where a
  harvested slot of a resident block would hit, which adds fills to the miss
  path that EXPIREs share. The lateness bound of the specification (section
  5.3) holds in RandomBackpressure at seed 1 only with the 16-cycle hold,
  which keeps the most recently released line alone.
- A START or RESTART waiting at ingress for a pop-gate entry holds back every
  port behind it, STOPs included.
- NOW may be written while ENABLE is clear and the heap is idle, but commands
  still queued inside ingress are not part of the idle condition. Software
  must clear ENABLE and wait for every response before writing NOW.
- A protected line whose protection is renewed by a prefetch hit just after
  an operation changed its minimum can lose the renewal to the late release.
  Only the prefetch hint is affected.
- The window and allocator proofs are bounded (depths 10 and 16) and run at
  two shared window entries. Coverage and the proofs are not yet part of CI.
- The timeliness bound of the specification (section 5.3) is checked by the
  top-level model, and no test checks the producer-index writeback bound of
  section 7.2.
- In the top-level random tests every command on one handle goes through one
  port, so commands on one handle from different ports are not covered. The
  quiescence check of memory lets up to CACHE_BLOCKS blocks differ, because
  they may still be cached.
- Verilator runs only four top-level tests at D = 4, LEVELS = 2.
- Synthesis reports a -530 ps path before repair, from a 54-fanout beat index
  in the leaf cache's MSHR table to its state, which the layout estimate
  closes by buffering. It has not been restructured in the RTL.
- The leaf-cache tests skip three memory-error cases (a fill error during a
  retry, a fill error with operations in flight, a writeback error) until
  fencing is built.
- The equivalence check of the routed netlist and the gate-level simulation
  were not run.

No test case is listed in `dv/known_failures.txt` at this time.
