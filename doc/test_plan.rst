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
quota counts, producer indices, root registers and every block of the leaf
region, read from memory or, where the block is cached, from its cache line
(section 5.3).
The memory front end checks the AXI handshakes, burst shapes and that no
block is read while a write of it awaits its response. Every test has a
cycle watchdog. The model has its own self-tests, which feed it a serial
executor's traffic and faulty variants of it.

All commands on one handle are sent through one port in the random tests,
so that port order is the order in which they take effect. Commands on one
handle from different ports are covered by CrossPortHandles alone, where the
model judges them as described in section 3.3.

The memory front end can answer chosen reads or writes with SLVERR or
DECERR: the next N accesses of a kind within an address range, each with a
given chance. The bench reports every error response to the model, which
keeps the fences, the error log and the failed rings from them. The tests
that check the counters and the error log read them at every quiescence.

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
fill SLVERR under random load on    FillErrorLoad          top-measure-faults,   passing
every port, fence clears after                             top-default-faults,
                                                           top-d64l3-faults
DECERR on a fill, FENCED, root      FillDecerr             top-measure-faults    passing
without the fenced block, LOST at
clear, STALE after it
FENCE_CLEAR of an open block, a     FenceClearCases        top-measure-faults    passing
clear whose read fails again
fence with reserved slots of the    FenceReserved          top-measure-faults    passing
block in the allocator
fenced block holding the last free  FullFenced             top-d4l2-faults       passing
slots, FULL and no hang
writeback SLVERR, LOST from the     WritebackError         top-measure-faults    passing
writeback buffer, zero and clear
FENCE_CLEAR answered while its      FenceAfterClear        top-measure-faults    passing
block is open, then a writeback
error fences it: fence kept, STOP
FENCED, START behind the clear
LOST, clear after zeroing
reset during a fence clear          ResetInFenceClear      top-measure-faults    passing
event write and producer-index      RingWriteErrors        top-measure-faults,   passing
write errors, flush and new ring                           top-default-faults,
of a failed owner                                          top-d64l3-faults
counters and error log against      every test of          top-measure-faults,   passing
the model                           test_faults            -sweep, -order
flush under traffic of the other    FlushUnderTraffic      top-measure-sweep,    passing
owners                                                     top-default-sweep,
                                                           top-d64l3-sweep
flush racing an expiry              FlushExpiryRace        top-measure-sweep,    passing
                                                           top-d4l2-faults,
                                                           top-default-faults,
                                                           top-d64l3-faults
new ring and enable after a flush   FlushReenable          top-measure-sweep,    passing
                                                           top-default-faults,
                                                           top-d64l3-faults
rebuild under traffic               RebuildUnderTraffic    top-measure-sweep,    passing
                                                           top-default-sweep,
                                                           top-d64l3-sweep
SWEEP_CTRL refusals and readback    SweepRefusals          top-measure-sweep,    passing
                                                           top-default-faults,
                                                           top-d64l3-faults
reset in the middle of a walk       ResetMidWalk           top-measure-sweep,    passing
                                                           top-default-sweep,
                                                           top-d64l3-sweep
flush over a fenced block           FlushFenced            top-measure-sweep     passing
commands on one handle from         CrossPortHandles       top-measure-order,    passing
several ports                                              top-default-sweep,
                                                           top-d64l3-sweep
producer-index writeback bound      ProducerBound          top-measure-order,    passing
                                                           top-default-sweep,
                                                           top-d64l3-sweep
NOW refused with a command inside   NowWriteInFlight       top-measure-order,    passing
the block, accepted when idle                              top-d4l2-faults,
                                                           top-default-faults,
                                                           top-d64l3-faults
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

3 Fault, sweep and ordering tests
=================================

These tests run in ``test_faults`` at small sizes in CI. Setting
``UTM_FULL=1`` runs the long traffic of FillErrorLoad, FlushUnderTraffic,
RebuildUnderTraffic, CrossPortHandles and ProducerBound.

3.1 Forcing a fill
------------------

A block of the measurement build is read again only after it has left the
four-line cache. The bench writes a timer of the block, then restarts
timers in twelve other blocks until the block's writeback has been
answered and no read of it has followed, and only then arms the read error
and sends the STOP that misses. The d4l2 build never evicts, so FullFenced
fails the first read of its last block, which is the read of a harvest.

3.2 What the model accepts
--------------------------

Where the specification leaves the timing free, the model accepts every
outcome that it allows, as listed below.

=============================== ===============================================
Case                            Accepted outcomes
=============================== ===============================================
STOP or RESTART in flight at    FENCED, or the outcome of the timer's state
the fill error                  before the fence
command accepted after the      FENCED until the clear's read returns OKAY;
FENCE_CLEAR write response      STALE for a timer of the block after it
START answered after a fence    a timer that may be delivered LOST, if it was
with a slot of the block        accepted within 32 cycles of the fence; an
                                error otherwise
LOST before any fence clear     only for a timer whose leaf entry was never
                                seen ARMED (START meeting the fence) or whose
                                writeback failed
EXPIRED event of a fenced       only if it was due at the fence
timer
FULL                            when the live timers outside fenced blocks,
                                the STARTs in flight and every slot of a
                                block fenced in the window fill the heap
command of an owner whose ring  BAD_OWNER or its normal outcome, until a read
failed                          of OWNER_CTRL shows the enable clear
writeback in flight at a ring   counted as delivered or discarded, with
failure                         COUNT, PROD_INDEX and ERROR_COUNT agreeing
timers of a failed ring that    ended unseen; ERROR_COUNT counts them
fall due
owner's timer due during a      an EXPIRED event during the walk, or freed
flush                           without an event
event interrupt after a flush   may stay raised until the next CONS_INDEX or
                                ring register write
producer-index write response   counted before or after the clear of the
between the address handshake   interrupt count. One answered before the
and the response of a           handshake must not count, and one answered
CONS_INDEX write                after the response must.
error log after an IRQ_STATUS   the fields of the last logged error with valid
clear with no new error         clear, or zero; an error between the clear's
                                issue and response on either side of it
second SWEEP_CTRL write         refused if a SWEEP_STATUS read after it still
                                shows busy; either outcome otherwise
NOW write                       refused while ENABLE is set, a command
                                accepted before it is unanswered or a live
                                timer is not due; accepted when disabled with
                                no timer and no response or event for 512
                                cycles; either in between
=============================== ===============================================

3.3 Commands on one handle from several ports
---------------------------------------------

CrossPortHandles sends two to four STOPs and RESTARTs of one handle on
different ports at once, to six handles at a time, with a tenth from the
other owner. The model holds the responses of a handle until none of its
commands is in flight. It then searches the serial orders that keep port
order and put a command after every command answered before it was
accepted, and the group passes when one order gives every status seen. The
timer ends stopped if a STOP succeeded, and otherwise keeps the range of
deadlines that the possible last RESTARTs give. Targets are at least 1,000
ticks from their deadline and RESTARTs move them at least 2,000 ticks out,
so no expiry falls inside a group, and the model fails the group if one
could.

3.4 Fence judged at the clear's answer
--------------------------------------

FenceAfterClear holds the failing write response of one block for 6,000
cycles. Once that writeback is open, it sends a STOP of the block, which
cannot read the block before the write response, writes FENCE_CLEAR of the
block while it is still open, and sends twelve STARTs after the clear is
answered. The test checks that the clear was answered before the error
response, so the memory latency forces the order. The STOP must answer
FENCED, the block must stay fenced after the error, and it is cleared only
after the bench zeroes it and writes FENCE_CLEAR again.

The slot of a START is chosen by the block and cannot be forced from the
ports. A START that took a slot of the fenced block must be delivered as a
LOST event, and any other START is an ordinary timer. The model checks both.
The test takes the block of the latest START, whose slots are the likeliest
to be in the allocator, and at seed 1 two of the twelve STARTs took one.

3.5 Other geometries
--------------------

top-default-faults and top-d64l3-faults run FillErrorLoad, RingWriteErrors,
FlushExpiryRace, FlushReenable, SweepRefusals and NowWriteInFlight on the
default and d64l3 builds, and top-default-sweep and top-d64l3-sweep run
FlushUnderTraffic, RebuildUnderTraffic, ResetMidWalk, CrossPortHandles and
ProducerBound there. Each of these targets takes under a minute. FillErrorLoad fails each fill with a chance that
grows with the cache size, because a larger cache reads less often. The
tests that fence a block by a forced eviction are not run there, because
each round of that eviction restarts timers in three times as many other
blocks as the cache holds, 192 on these builds.

4 Performance
=============

The measurements run at the measurement build in ``test-top-measure-perf``,
with memory at 200-cycle reads and write responses and 16 reads in flight.
Each figure is printed as a ``PERF`` line, also kept in ``perf.txt``, followed
by the conditions that it was measured under. A missed target is reported as
MISSED and does not fail the test. The model checks every response and event
of these runs as in any other test, and a disagreement fails it.

4.1 Command traffic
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

4.2 Conditions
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
throughput beside an owner flush    FlushCost      About 1,000 timers, a quarter of them of the
                                                   flushed owner and 12 of each of 62 others. The
                                                   random-handle traffic of the other owners, 150
                                                   warm-up and 400 measured commands, once alone
                                                   and once started with the flush of the
                                                   disabled owner.
owner flush over a full heap        FlushCost      Every slot of the 512 blocks live, time held,
                                                   most timers of the flushed owner. The flush runs
                                                   from the SWEEP_CTRL write response to the issue
                                                   of the SWEEP_STATUS read, polled back to back,
                                                   that finds busy clear.
=================================== ============== ================================================

4.3 Results
-----------

The figures of one run at seed 1 are listed below. In that run every STOP
and RESTART of the throughput windows was answered OK, the generator never
left the ports idle while one was ready, and the memory answered every read
in 200 or 201 cycles. The start latency and burst figures come from
test-top-measure-burst at seed 1 on the same RTL.

=================================== ======================== ====================== =========
Measure                             Result                   Target                 State
=================================== ======================== ====================== =========
command throughput, 90% hits        4.10 cycles (93.7 M/s)   4 cycles (96 M/s)      missed
command throughput, random handles  13.58 cycles (28.3 M/s)  16 cycles (24 M/s)     met
start latency at 10% fill           9.00 cycles              reference
start latency at 95% fill           9.00 cycles              11.2 cycles (1.25x)    met
burst of 4,096 deadlines on a tick  10.94 cycles (35.1 M/s)  32 cycles (12 M/s)     met
expiry timeliness at half load      1.21% within 2 ticks     99.9% within 2 ticks   missed
pop loop on a cache hit             30 cycles                48 cycles (budget)     met
=================================== ======================== ====================== =========

The hit window ran at 0.121 block reads per command (87.9% hits) and the
random-handle window at 0.848. The start latency samples saw 409 to 419 and
3,891 to 3,899 live timers. The first event of the burst was written 236
cycles after its deadline and the last 44,812 cycles after it. The pop loop
comes from test-top-measure-pop-loop (PRESCALE 1, the median of 21 pops that
hit of 24).

The timeliness window had 989 events due in 125 ticks (about 7.9 per tick,
one per 48 cycles) at 1.345 block reads per command. Their median lateness
was 49.4 ticks and the largest 85.5 ticks. Of the 592 pops while the traffic
ran, 503 overlapped another pop of the same deadline and 447 missed the leaf
cache, and the walk sent 933 prefetches.

The hit figure depends on the hit rate that the traffic reaches, which varies
with the seed. ThroughputHits alone gave 4.10 cycles at 88.9% hits at seed 2
and 4.30 cycles at 86.6% hits at seed 3.

test-top-measure-perf took 465 seconds of wall time on a loaded machine.

The cost of an owner flush is measured in ``test-top-measure-flush``. Its
figures at seed 1 are listed below.

=================================== ======================== ======================
Measure                             Result                   Target
=================================== ======================== ======================
random handles, other owners alone  14.30 cycles (26.9 M/s)  16 cycles (24 M/s)
same, beside an owner flush         15.94 cycles (24.1 M/s)  reference
ratio beside a flush to alone       1.11                     reference
owner flush over a full heap        29,464 cycles            reference
=================================== ======================== ======================

Both throughput windows were all OK, at 0.863 and 0.938 block reads per
command. The flushed owner held 248 of 993 live timers. Its flush was written
3,334 cycles before the second window opened, was still running when the
window closed and was seen idle 1,580 cycles later. The full-heap flush
covered 4,096 timers in all 512 blocks, 3,349 of them of the flushed owner. It
read each block once, and 747 timers of the other owners stayed live. The
SWEEP_STATUS reads were issued back to back and each was answered in about 4
cycles, which bounds the error of the figure. The target took 166 seconds of
wall time on a loaded machine, of which most is spent filling the heap.

4.4 Cycle accounting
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
operation entered the leaf cache                        1,609  1.07
fill installed                                          182    0.12
operation waited for the other phase                    1,710  1.14
operation refused (RES_RETRY)                           183    0.12
only operations behind an issued one of their block     1,540  1.03
only operations behind a parked one of their block      926    0.62
STARTs waited for the stash                             0      0.00
======================================================= ====== ===========

The leaf cache takes an item every other cycle, so an operation that is ready
in the other phase waits one cycle. An operation waits in the window while an
older one of its block is issued or parked, and an operation that reaches a
line still waiting for parked replays is refused and issued again. In that
run STOPs handed over 411 slots and 15 HARVESTs reserved 39, and the stash
was never empty. Of the 455 STARTs, 77 parked on a miss.

5 Coverage
==========

5.1 Line and branch coverage
----------------------------

``make coverage`` runs every test target of the unit and top-level benches on
Verilator with line and branch coverage, merges the runs and writes the
figures per unit and the uncovered lines of each unit to
``build/coverage/report.txt``. Branches are the if, else, case and ternary
points that Verilator counts. The bound checkers are left out, and every
other exclusion is listed with its reason in ``dv/coverage/exclusions.csv``.
The target fails below 90% of lines or of branches, and fails when any run
fails, because a failed run leaves a partial count. The figures are given in
the README.

The reference model self-test (test-top-model) runs no RTL, and
test-top-d4l2-verilator and test-sweep_d8_l3_verilator repeat tests that the
run already holds, so these three are left out.

5.2 Cover points
----------------

The top-level bench samples the cover points below with cocotb-coverage and
writes their hits into each run folder. ``make coverage`` adds them up over
every top-level run into ``build/coverage/cover_points.txt`` and fails when a
corner case of the table is not hit, unless ``dv/coverage/unhit.csv`` lists it
with its reason.

============================== ==================================================
Point                          Bins
============================== ==================================================
top.rsp.opcode                 START, STOP, RESTART and an unknown opcode
top.rsp.status                 every response status
top.rsp.port                   every command port
top.rsp.opcode_x_status        every legal pair of opcode and status
top.event.owner_low            owners 0 to 7 and 8 or above
top.event.lateness             under 64, 512 and 4,096 cycles late, and later
top.corner                     the corner cases of the table below
============================== ==================================================

The corner cases are recognized from the ports and the model as follows.

======================================================= ================================================
Bin of top.corner                                       Sampled when
======================================================= ================================================
stop (restart) at root match, stop (restart) won        a STOP (RESTART) accepted within two ticks of its
                                                        timer's deadline is answered OK
stop (restart) at root match, expiry won                the same command is answered STALE
restart raising a block minimum during a sibling fill   a RESTART that moves the earliest timer of its
                                                        block later is answered OK, and a read of another
                                                        block of the same parent row was open at its
                                                        acceptance or started before its answer
stale handle after slot reuse                           a STOP or RESTART is answered STALE while its
                                                        slot holds a newer handle
stop (restart) from a non-owner                         a STOP (RESTART) is answered NOT_OWNER
insert across the tick wrap                             a START or RESTART whose deadline passes 2^32 is
                                                        answered OK
event of a timer inserted across the tick wrap          such a timer's EXPIRED event is written
START answered FULL                                     a START is answered FULL
START answered QUOTA with every slot live               a START is answered QUOTA with every slot live
fill error under load                                   a leaf read is answered SLVERR or DECERR with 8
                                                        or more commands in flight
======================================================= ================================================

5.3 Leaf cache view
-------------------

The quiescence check reads the cached leaf lines through
``dv/top/utm_lcache_view.sv``, which is bound into ``utm_top`` for simulation
only and shows the signals below as ``u_lcache_view.NAME``. Where a line is
valid, its row replaces the block's memory image before the comparison with
the model.

======================= =================================== ==========================================
Signal                  Width                               Contents
======================= =================================== ==========================================
view_line_valid         CACHE_BLOCKS                        line holds a block
view_line_block         CACHE_BLOCKS x BLOCK_BITS           block number of each line
view_line_dirty         CACHE_BLOCKS x D                    entries written since the fill
view_line_data          CACHE_BLOCKS x 64 D                 row of each line, entry i in bits 64i up
======================= =================================== ==========================================

The view reads ``u_lcache.u_tags.line_valid_q``, ``line_block_q`` and
``line_dirty_q``, and the array ``mem`` of the data RAM's register model
(``u_lcache.u_exec.u_data_ram.g_registers``). A renamed one breaks the
simulation build, not the check.

5.4 Watchdogs
-------------

Every test ends by a cycle watchdog of its own bench, whatever the RTL does.
The unit tests take theirs from ``dv/common/watchdog.py``: the cocotb test
fails once the clock has run the test file's WATCHDOG_CYCLES, and the random
benches start the same watchdog with their cycle limit. The top-level bench
counts cycles in its clock loop. The SystemVerilog RAM and reset benches end
in ``$fatal`` after twice their stimulus length.


6 Protocol model and expiry review cases
========================================

These tests turn the pipeline model's counterexamples (Uglich-TMU Protocol
Models, cases PM-17 to PM-19) and the findings R28 to R30 of the Uglich-TMU
Design Review Record into top-level runs. They are in ``test_models`` and
run on the measurement build, and ZeroDurationAtTick on the d4l2 build as
well. The model judges every response and event as in any other test, and
each test adds the checks listed below.

6.1 Placing a cold due block
----------------------------

The slot of a START is chosen by the block, so the tests take timers that
are already live. A due block is made by a RESTART of one of its timers to
a deadline 24 ticks ahead, placed at least 64 cycles from a tick so that
the model knows it exactly. The bench then restarts timers in twelve other
blocks until the block has left the cache (read through the cache view).
The prefetch walk would fetch the block again one tick plus 256 cycles
before its deadline. To take that chance away, two blocks of lower number
get the same deadline, because ties are broken by the lower position. Their
prefetches take the two held miss registers. At 200 cycles before that
horizon the memory's read latency is raised to 1,200 cycles and twenty
RESTARTs of other cold blocks are sent on ports 1 to 7, so every command
miss register stays open over the tick. The command under test is sent on
port 0.

The acceptance cycle of a command relative to a tick is known only to
within the width of the time-base calibration (9 cycles at PRESCALE 128).
Each run logs the cycle that it reached. PM-18 sends the START in every
cycle from 3 ticks before the root's deadline to 1 tick after it, one run
per cycle, and tries the cycle before the tick again, up to 24 runs at each
PRESCALE. A run whose START deadline, read from its event, misses the aim
by more than two ticks corrects the aim and is repeated. The root's
deadline alternates in parity from run to run, so that a port that accepts
on every other cycle still reaches odd distances. PM-18 restarts a timer of a block
whose every slot is live, so the START lands in another block, and starts
one timer after each run to keep the heap filled. The d4l2 build has no
full block at that fill, so there the START may share the block.

6.2 Cases
---------

The cases, the checks that each test adds and the state of a run at seed 1
on the committed RTL are listed below.

========================== ==================================== ========================== =========
Case                       Test and added checks                Target                     State
========================== ==================================== ========================== =========
PM-17 (R26)                StopRetryAtExpiry. The timer ends    top-measure-models         passing
                           once, by a successful STOP and no
                           event or by a STALE STOP and one
                           event. Every run ends.
PM-18 (R27)                ZeroDurationAtTick. The event of     top-measure-models,        failing
                           the earlier deadline is written      top-d4l2-models
                           first, and one run puts the START
                           one tick before the root.
PM-19                      RestartAtMissedPop. One event, at    top-measure-models         passing
                           T + 5 after a successful RESTART
                           and at T after a STALE one, and at
                           least one RESTART succeeds.
R28                        ExpiryUnderCommandMisses. Two        top-measure-expiry-review  passing
                           blocks due on each of 16 ticks
                           under RESTARTs of other blocks,
                           once at one per 16 cycles and
                           once at one per 8. Each event
                           within the bound of section 5.3 of
                           the interface specification, with
                           its backlog.
R29                        StopOfPrefetchedBlock. A STOP sent   top-measure-expiry-review  passing
                           when the prefetch read of its
                           block starts is answered within
                           the read latency plus 200 cycles.
R30                        ExpireFillError. SLVERR on the fill  top-measure-expiry-review  passing
                           under the EXPIRE, answered after
                           the tick. The block is fenced, its
                           timer has no EXPIRED event, the
                           next deadline's event meets the
                           bound, and fence clear delivers
                           the timer as LOST.
========================== ==================================== ========================== =========

6.3 Results
-----------

The figures below are from the runs of the table above. PM-17 and PM-19 log
the acceptance cycle of each run relative to the latest cycle at which the
tick can fall.

========================== ====================================================
Run                        Result
========================== ====================================================
PM-17                      STOP answered OK in all 23 runs, from 7 cycles
                           before the tick to 97 after it
PM-18                      at PRESCALE 1 the first run put the START 1 tick
                           before the root (deadline 6602 against 6603), and
                           its event was written after the root's. An earlier
                           version of the test failed the same way at 3 ticks
                           (6580 against 6583)
PM-19                      RESTART OK in all 15 runs, event at T + 5
R28 at one per 16 cycles   events at most 28 cycles after their tick, all 32
                           within 2 ticks
R28 at one per 8 cycles    median 1,351 and maximum 2,192 cycles after the
                           tick, 8 of 32 events within 2 ticks
R29                        STOP answered 224 cycles after acceptance in each
                           of 3 runs, the tick 1,246 or more cycles away
R30                        fill error answered after the pop of T, next
                           event 14 cycles after its tick
========================== ====================================================

Whether a PM-17 run met the exact order of case 6.9 (STOP retried while the
EXPIRE of its block takes a held miss register) cannot be seen from the
ports, and the window's bound checker judges the order of each run. Every
STOP up to 97 cycles after the tick took effect before the EXPIRE of its
block, so the sweep did not reach the cycle at which the EXPIRE is ordered
first.

A run of test-top-measure-models (235,000 simulated cycles) took 4 minutes
with one other simulation running on the machine and up to 14 minutes on a
busier one. test-top-measure-expiry-review took 3 minutes and
test-top-d4l2-models under a minute, where its test fails early.
