# Uglich-TMU

Uglich-TMU is a hardware timer manager in SystemVerilog. It holds up to a
million timers with exact 32-bit deadlines in a D-ary heap of minima whose
leaf level lives in DRAM, serves 8 command ports and 64 owners with quotas,
and delivers expiry events to per-owner rings in memory. One clock and one
active-low asynchronous reset serve the whole block.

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
 +----------------+ <-- stash, harvest       ^  | prefetch
   | leaf ops   ^ results    +-------+       |  |
   v            |            | alloc |       |  |
 +----------------+ -------> +-------+       |  |
 |  leaf cache    | <-----------------------------+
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

Commands enter through ingress, which checks them, reserves quota and
computes deadlines, and pass through the ordering window to the leaf cache.
Every change of a leaf block's minimum travels up the on-chip levels to the
root. When the root's deadline is due, the root issues an EXPIRE down the
same command path, and the events leave through the event queue to the
owners' rings.

## Features

- Up to D^LEVELS timers (D from 4 to 64, LEVELS from 2 to 4), 1,048,576 at
  the default D = 32 and LEVELS = 4
- Exact deadlines compared in serial arithmetic against a 32-bit time base
- START, STOP and RESTART on 1 to 8 AXI4-Stream command ports, with responses
  in port order
- 32-bit handles with a 12-bit generation, so a stale handle is refused
- 1 to 64 owners with quotas, per-owner event rings and interrupt moderation
- 4-way write-back leaf cache with 16 MSHRs, two of them held for expiry and
  prefetch
- 64-entry ordering window with per-block order and restart coalescing
- Events in nondecreasing deadline order, and each START ends in exactly one
  event or one successful STOP
- Memory errors fence the affected block or ring and never hang the block
- AXI4 memory master (512-bit data, 40-bit address) and AXI4-Lite registers

## Running the tests

The command below runs lint, every test, the elaboration check and the
mutant runs. The CI script `.ci/run` runs the same command.

```
make ci
```

Other targets are `make lint`, `make test`, `make elab`, `make mutants`,
`make model` (protocol models), `make synth` (the default build with memory
macros) and `make pnr` (place and route of the layout build). The tools that
run each step and their versions are listed in `tools/README.rst`.

## Measured results

The table below gives each figure with the make target that measures it.

| Figure                                         | Target      | Result            |
|------------------------------------------------|-------------|-------------------|
| Command throughput, 90% hits                   | `make test` | not measured yet  |
| Command throughput, random handles             | `make test` | not measured yet  |
| Start latency at 95% fill over 10% fill        | `make test` | not measured yet  |
| Events within 2 ticks at half load             | `make test` | not measured yet  |
| Drain rate of 4,096 deadlines on one tick      | `make test` | not measured yet  |
| Clock and area, default build with macros      | `make synth`| not measured yet  |
| Slack, routing and DRC of the layout build     | `make pnr`  | not measured yet  |
| Mutants caught                                 | `make mutants` | not measured yet |

## Known issues

- The lint and elaboration checks fail until every unit's RTL is present.
- The mutant lines have not been drawn yet, so `make mutants` runs no mutant.
