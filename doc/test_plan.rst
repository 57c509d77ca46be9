=====================================
Uglich-TMU Top-Level Test Plan
=====================================

.. ============================================================================
.. test_plan.rst
.. Features and corner cases against top-level tests
.. ============================================================================

1 Bench
=======

The top-level bench drives ``utm_top`` from cocotb with pyuvm and checks it
against the transaction-level reference model in ``dv/model``, which keeps
the live timers in a plain sorted map and was written from the interface
specification alone. The memory is the cocotb AXI sparse memory behind a
latency front end (200-cycle reads and write responses, 16 reads in flight,
random ready and extra delay where a test asks for it). Registers are reached
through the cocotb AXI4-Lite master. The command and response ports are
driven by one driver for all ports, because they are packed vectors.

The model checks every response in port order (status, cookie, handle),
every event (content, ring position, deadline order, never before the
deadline, within the latency bound after it), each START's single end, the
producer-index writeback rule, the interrupt level, and at quiescence the
quota counts, producer indices, root registers and the leaf region in memory.
The memory front end checks the AXI handshakes, burst shapes and that no
block is read while a write of it awaits its response. Every test has a
cycle watchdog. The model has its own self-tests, which feed it a serial
executor's traffic and faulty variants of it.

All commands on one handle are sent through one port in the random tests,
so that port order is the order in which they take effect. Commands on one
handle from different ports, whose order is free, are therefore not covered.

2 Tests
=======

The tests and the make targets that run them are listed below. The states
are those of a run of every target at seed 1 on the committed RTL, with the
assertions of the bound checkers on.

=================================== ====================== ===================== =========
Feature or corner case              Test                   Target                State
=================================== ====================== ===================== =========
model checks can fail               model self-tests       test-top-model        passing
register reset values, access,      RegisterMap            top-measure-directed  passing
unmapped addresses, field masks
no memory access before ENABLE      QuietBeforeEnable      top-measure-directed  passing
QUOTA, RING_SIZE, ring register,    RegisterMap,           top-measure-directed  passing
CONS_INDEX refusals                 RingRegisters
every status and the ingress        Statuses               top-measure-directed, passing
check order                                                top-d4l2, top-p1o1
ignored fields (START handle,       Statuses               top-measure-directed  passing
RESTART tag, reserved bits)
duration 0, disabled owner events   Statuses               top-measure-directed  passing
deadline order, ties in slot order  ExpiryOrder            top-measure-directed, passing
                                                           top-d64l3
keys near 2^31, horizon             LongDurations          top-measure-directed  passing
ring filled to its quota, index     RingToQuota            top-measure-directed, passing
wrap modulo twice the size                                 top-p1o1
interrupt moderation by count and   Interrupts             top-measure-directed  passing
ticks, clear by CONS_INDEX
every port at once, faults, stale   RandomTraffic          top-measure-random,   passing
and foreign handles                                        top-d4l2, top-p1o1
back-pressure on responses,         RandomBackpressure     top-measure-random    passing
commands and memory
stop or restart at the root match   StopAtExpiry           top-measure-races     passing
failing and merged inserts earlier  FailedInserts          top-measure-races,    passing
than the root                                              top-d4l2
stale handle after slot reuse       StaleAfterReuse        top-d4l2              passing
stop from a non-owner               Statuses, random tests top-measure-*         passing
restart raising a block minimum     RestartRaise           top-measure-races     passing
during a sibling fill
reset in mid-traffic, access in     ResetInTraffic         top-measure-races     passing
the first cycle after reset
100% occupancy with quota           FullOccupancy          top-d4l2              passing
exhausted, FULL
default geometry bring-up           Smoke                  top-default,          passing
                                                           top-d64l3
timers before, at and after the     TickWrap               top-measure-directed, passing
32-bit tick wrap, restarts and                             top-d4l2
stops across it, NOW write refusals
fill errors, fencing, fence clear,  none                   none                  not built
LOST events, ring write errors
owner flush and rebuild             none                   none                  not built
fenced free counts and stash,       none                   none                  not built
flush drain
=================================== ====================== ===================== =========

The window entry held for HARVEST and the merged RESTART's hand-over of its
deadline and gate entry are covered by the window's own tests
(test-order_* and test-order_random_*), because neither can be forced from
the ports. test-top-d4l2-verilator runs Statuses, StaleAfterReuse,
FailedInserts and RandomTraffic of the d4l2 build on Verilator.

TickWrap writes NOW to 0xFFFFFF00 while the block is disabled and idle, so
the wrap comes 256 ticks later. With time held, it reads the root registers
while live deadlines lie on both sides of the wrap and compares them with the
earliest live timer in serial order. The test quiesces only when no live
deadline lies across the wrap, although the model now orders deadlines in
serial arithmetic and could check the root there too. LongDurations covers
keys near 2^31. A merged
RESTART is not forced: FailedInserts sends adjacent RESTARTs of one handle,
which the window may or may not merge, and both outcomes are checked.

3 Performance
=============

The measurements run at the measurement build in ``test-top-measure-perf``,
with memory at 200-cycle reads and write responses and 16 reads in flight.
Each figure is printed as a ``PERF`` line, also kept in ``perf.txt``, followed
by the conditions that it was measured under. A missed target is reported as
MISSED and does not fail the test. The model checks every response and event
of these runs as in any other test, and a disagreement fails it.

3.1 Command traffic
-------------------

One generator offers the command traffic of the throughput and timeliness
measurements. It deals
RESTART, START and STOP from a shuffled deck of ten cards (four, three and
three). A STOP or RESTART is aimed only at a live timer with no STOP in
flight, and while a handle has a command in flight, its next one goes to the
same port. Every STOP and RESTART therefore finds its timer live, and the
status mix printed with each figure is all OK. The block chooses the slot of
every START. A card aimed at the hot blocks that finds no target there for
64 cycles is aimed at any live timer instead, and these cards are counted.

Throughput is measured over a window of answered commands that follows a
warm-up. The window opens and closes at the handshakes of two responses, and
every port is offered four commands deep until it closes. The block reads
per command are the memory reads in that window, and the hit rate is one
minus that figure, because every command makes one leaf access. The window
also counts the cycles in which a port was ready and no port was offered a
command, which shows whether the generator kept up.

3.2 Conditions
--------------

The conditions of each measurement are listed below.

=================================== ============== ================================================
Measure                             Test           Conditions
=================================== ============== ================================================
command throughput, 90% hits        ThroughputHits 512 timers. Every STOP and 98% of RESTARTs
                                                   aimed at the 4 blocks where the latest STARTs
                                                   landed, the other RESTARTs at any live timer.
                                                   300 warm-up and 1,500 measured commands.
command throughput, random handles  RandomHandles  1,024 timers. Targets drawn uniformly from the
                                                   live timers. 150 warm-up and 600 measured
                                                   commands.
start latency at 10% and 95% fill   FillAndBurst   Time held. 128 STARTs on port 0, one at a time,
                                                   each followed by a STOP of a random live timer on
                                                   another port, so the fill holds. Latency runs from
                                                   the command handshake to the response handshake.
burst of 4,096 deadlines on a tick  FillAndBurst   Every slot filled with one deadline while time is
                                                   held, then PRESCALE 1. The drain runs from the
                                                   cycle the deadline is due to the last event write.
expiry timeliness at half load      RandomHandles  After the throughput window, at PRESCALE 384, one
                                                   command per 32 cycles, STARTs and RESTARTs of 1 to
                                                   8 ticks, no target due within 2 ticks. Events whose
                                                   deadline falls in the window of 1,500 commands.
                                                   Lateness runs from the cycle in which now reaches
                                                   the deadline to the address handshake of the
                                                   event write.
=================================== ============== ================================================

3.3 Results
-----------

The figures of one run at seed 1 are listed below. In that run every STOP
and RESTART of the throughput windows was answered OK and the memory answered
every read in 200 or 201 cycles. The generator left the ports idle while one
was ready in 201 of the 5,372 cycles of the hit window, because no hot timer
was free of commands in flight, and never in the random-handle window.

=================================== ======================== ====================== =========
Measure                             Result                   Target                 State
=================================== ======================== ====================== =========
command throughput, 90% hits        3.58 cycles (107.2 M/s)  4 cycles (96 M/s)      met
command throughput, random handles  15.06 cycles (25.5 M/s)  16 cycles (24 M/s)     met
start latency at 10% fill           9.02 cycles              reference
start latency at 95% fill           9.00 cycles              11.3 cycles (1.25x)    met
burst of 4,096 deadlines on a tick  31.00 cycles (12.4 M/s)  32 cycles (12 M/s)     met
expiry timeliness at half load      0.0% within 2 ticks      99.9% within 2 ticks   missed
=================================== ======================== ====================== =========

The hit window ran at 0.090 block reads per command (91.0% hits) and the
random-handle window at 0.845. The start latency samples saw 409 to 419 and
3,891 to 3,899 live timers. The first event of the burst was written 232
cycles after its deadline and the last 126,974 cycles after it.

The timeliness window had 993 events due in 125 ticks (about 7.9 per tick,
one per 48 cycles) at 1.043 block reads per command. Their median lateness
was 262 ticks and the largest 509 ticks. Events were written more slowly than
they fell due, so the backlog grew for as long as the traffic ran.

The hit figure depends on the hit rate that the traffic reaches, which varies
with the seed. ThroughputHits alone gave 4.42 cycles at 88.3% hits at seed 2
and 4.02 cycles at 88.4% hits at seed 3.

test-top-measure-perf took 708 seconds of wall time and test-top-measure-burst
146 seconds, on a loaded machine. The burst alone drains for about 127,000
cycles.

3.4 Cycle accounting
--------------------

ThroughputHits also prints where the cycles of its window went, from a probe
bound into ``utm_top`` for simulation only (``dv/top/utm_perf_probe.sv``).
Every cycle is charged to exactly one class, in the order of the table below:
what entered the leaf cache in that cycle, or else why nothing did. Leaf
operations are counted by kind and result, and the mean number of window
entries in each state is printed. The classes of the seed 1 run are listed
below.

======================================================= ====== ===========
Class                                                   Cycles Per command
======================================================= ====== ===========
operation entered the leaf cache                        1,583  1.06
fill installed                                          129    0.09
operation waited for the other phase                    1,466  0.98
only operations behind an issued one of their block     1,632  1.09
only operations behind a parked one of their block      562    0.37
STARTs waited for the stash                             0      0.00
======================================================= ====== ===========

The leaf cache takes an item every other cycle, so an operation that is ready
in the other phase waits one cycle. An operation waits in the window while an
older one of its block is issued or parked. In that run STOPs handed over 399
slots and 19 HARVESTs reserved 53, and the stash was never empty.
