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
assertions of the bound checkers on. Section 10 gives the cases that
``make ci`` runs, at which size and on which simulator, and those that only
``make regress`` runs.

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
the same at seed 13                 RandomBackpressure     top-measure-          passing
                                                           backpressure-13
event write responses held 4,500    LateEventWrites        top-measure-late-     passing
cycles, events over 4,096 cycles                           events
late within the lateness bound
stop or restart at the root match   StopAtExpiry           top-measure-races     passing
failing and merged inserts earlier  FailedInserts          top-measure-races,    passing
than the root                                              top-d4l2
stale handle after slot reuse       StaleAfterReuse        top-d4l2              passing
stop from a non-owner               Statuses, random tests top-measure-*         passing
restart raising a block minimum     RestartRaise           top-measure-races     passing
during a sibling fill
reset in mid-traffic, access in     ResetInTraffic         top-measure-races     passing
the first cycle after reset
bring-up from the random start      PowerOnReset           top-measure-power-on  passing
state of seed 12 (fixed by its
target)
100% occupancy with quota           FullOccupancy          top-d4l2              passing
exhausted, FULL
one slot handed out 4,098 times, so  GenerationWrap         top-d4l2-generation   passing
its generation wraps through 0,
stale handles around the wrap, a
timer of the wrapped generation
fires
STARTs of one owner on every port   QuotaRace              top-d4l2              passing
at once near its quota, with STOPs
and a CONS_INDEX write in flight
default geometry bring-up           Smoke                  top-default,          passing
                                                           top-d64l3
timers before, at and after the     TickWrap               top-measure-directed, passing
32-bit tick wrap, restarts and                             top-d4l2
stops across it, NOW write refusals
NOW held for PRESCALE cycles after  TickRestart            top-d4l2              passing
its write, a PRESCALE change (also
from 0) counting from its write
CONS_INDEX values with bits at or   ConsumerIndexBits      top-d4l2              passing
above bit k + 1 refused, COUNT kept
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
the ports.

GenerationWrap starts a timer in every slot of the d4l2 build but one, then
starts and stops a timer 4,098 times, so that every START must take that
slot and its generation passes 4,095, 0 and 1. Around the wrap it sends a
STOP and a RESTART of the previous handle, which must answer STALE. It passed
at seed 3 in a run of the case alone, in 152,213 cycles and 889 s of wall
time beside one other simulation, so it has a target of its own.

PowerOnReset brings the block up and runs eight short timers. Its target
fixes the seed at 12, where the simulator's random start state of the
measurement build holds the block's internal reset already asserted at time
0 with AXI valids high, and the clock starts high. No edge then reaches the
flops before the first rising clock edge at 10 ns, so they keep those values
until it, and a_reset_quiet of the AXI master's checker fails at that edge.
The internal reset is taken to start asserted because a falling edge of
``rst_n`` at 1 ns, in a run by hand at that seed, cleared no output before
the next clock edge, while at seeds 13, 14 and 16 it cleared them at once.
The checker now takes its reset flag as sampled at each edge, so the edge at
which the flops first take the reset is not checked, and the case passes.

TickWrap writes NOW to 0xFFFFFF00 while the block is disabled and idle, so
the wrap comes 256 ticks later. With time held, it reads the root registers
while live deadlines lie on both sides of the wrap and compares them with the
earliest live timer in serial order. The test quiesces only when no live
deadline lies across the wrap, although the model now orders deadlines in
serial arithmetic and could check the root there too. LongDurations covers
keys near 2^31. A merged
RESTART is not forced: FailedInserts sends adjacent RESTARTs of one handle,
which the window may or may not merge, and both outcomes are checked.

The longest cases run in targets of their own, so that a parallel make runs
them side by side: the rounds of FenceClearRace in
test-top-measure-fence-race-a and -b (section 6.4), StartInFencedBlock in
test-top-measure-fences and StartBehindClear in
test-top-measure-fences-behind, and the start latency in
test-top-measure-latency, apart from the burst of test-top-measure-burst.
No case was dropped and no measurement window was shortened. The longest
top-level targets stand first in the list that ``make test`` runs, because a
parallel make starts its goals in list order and the unit benches would
otherwise come first.

``make -j4`` was run over every test-top-measure target on the tree before
the split (goals in name order) and after it (goals in the order of that
list). The wall time of each target, from the creation of its run folder to
its exit code, is listed below. The two runs overlapped for most of their
length, and other simulations shared the 8 cores at a load average of 30 to
50, so the times are several times those of an idle machine, and a target
that started later met a heavier load (the burst took 2,120 s after the
split for less work than the 955 s before it). Neither run was finished:
both were stopped when the time set aside for them ran out, the run before
the split after 4,723 s with 13 of its 20 targets done, and the run after
it after 3,453 s with 7 of its 24 done, so no total wall time was measured.
test-top-measure-models had run for 2,858 s in the first of them and was
not done.

================================ ==================================== ====================================
Target                           Before the split                     After the split
================================ ==================================== ====================================
test-top-measure-fences          3,464 s (three cases)                2,893 s (StartInFencedBlock and
                                                                      StartBehindClear)
test-top-measure-fence-race-a    none                                 1,633 s
test-top-measure-fence-race-b    none                                 1,670 s
test-top-measure-burst           955 s (start latency and burst)      2,120 s (burst)
test-top-measure-latency         none                                 1,101 s
test-top-measure-perf            not reached                          1,720 s
test-top-measure-directed        487 s                                443 s
================================ ==================================== ====================================

Each case that fills the whole heap takes over 1,000 s on such a machine.
Before the split the three cases of test-top-measure-fences took 1,408 s
(StartInFencedBlock), 1,309 s (StartBehindClear) and 722 s (FenceClearRace,
which ends after its first round, section 6.4) in turn. After it
test-top-measure-fences was still the longest target, at 1,682 s and
1,178 s for its two cases, so StartBehindClear now runs alone in
test-top-measure-fences-behind. That target was made after these runs. Run
afterwards beside one other simulation, it passed in 167 s of simulation,
which shows how much of the times above is load.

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
FULL                            when at one point between the START's
                                acceptance and its response the live timers,
                                the other STARTs in flight that are still
                                unanswered or answered OK, and every slot of a
                                block fenced in that interval fill the heap,
                                and still once each of those STARTs answers
START answered OK               when at one point of that interval a slot
                                outside the blocks fenced throughout could be
                                free, taking as possibly ended a timer that is
                                due, one named by a STOP of its owner in
                                flight, one named by a RESTART of its owner
                                in flight whose new deadline can be due, and
                                a timer of an owner under flush once the
                                owner's commands in flight at the SWEEP_CTRL
                                write have answered, and a START in flight as
                                not yet placed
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
EXPIRED event later than the    accepted once enough EXPIRED events of its
lateness bound counted from the deadline follow it, each widening the bound
events written before it        by L + 64, from live timers set before its
                                deadline whose deadline may be the same; an
                                error once too few of them can
NOW write                       refused while ENABLE is set, a command
                                accepted before it is unanswered or a live
                                timer is not due; accepted when disabled with
                                no timer and no response or event for 512
                                cycles; either in between
=============================== ===============================================

The QUOTA decisions of one owner are judged together. Every START of the
owner that passes ingress is decided at one point of its interval, and a
START that passes the QUOTA check adds one unit to the count that every
later decision sees, unless it gives the unit back by answering FULL. The
model keeps, for each owner, every set of decisions of
its STARTs in flight that some order allows, with the count outside those
STARTs bounded by the range it took since the last step (lowered by the
owner's STOPs in flight and raised by a CONS_INDEX write in flight). Each
answer keeps only the sets in which its START decided as answered, so two
OK answers that only one free unit allows, or two QUOTA answers that need
each other's unit, fail even though each alone is legal. The set is rebuilt
from empty once no START of the owner is in flight. An owner whose ring
failed, or that has more than 32,768 possible sets, is judged one answer at a
time until then, and the count of such periods is printed as
``joint_suspended`` in the model statistics (none in QuotaRace, which keeps
eight STARTs and a STOP of one owner in flight at once). A FULL answer is
judged again each time one of the STARTs that it counted on as holding a
slot answers otherwise than OK.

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

The slot of a START is chosen by the block. A START that took a slot of the
fenced block must be delivered as a LOST event, and any other START is an
ordinary timer. The model checks both. The test takes the block of the
latest START, whose slots are the likeliest to be in the allocator, and at
seed 1 two of the twelve STARTs took one. StartBehindClear makes every
START behind the clear take one (section 6.3).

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

The measurements run at the measurement build, with memory at 200-cycle
reads and write responses and 16 reads in flight. The throughput figures run
in ``test-top-measure-perf``. The timeliness figure needs at least 4,000
events and runs in ``test-top-measure-timeliness``, which ``make regress``
runs at seeds 1 to 3 (``make test-top-measure-timeliness SEED=N`` runs one).
Each figure is printed as a ``PERF`` line, also kept in ``perf.txt``, with
its target and state (met or MISSED), followed by the conditions that it was
measured under. A case whose target is missed fails once its figures are
printed, and a target that is knowingly missed is listed in
``dv/known_failures.txt``. A ThroughputHits window outside its hit-rate band
(section 4.1) prints its throughput as off condition instead of met or
MISSED. The share of events within 2 ticks decides Timeliness, and its
median, 99.9th percentile and latest lateness are printed against 2 ticks
beside it. The model checks every response and event of these runs as in
any other test, and a disagreement fails it.

ThroughputHits, RandomHandles, StartLatency and FillAndBurst have one size,
so ``make ci`` runs them exactly as ``make regress`` does. Each measures its
target in CI under the conditions of section 4.2 and fails there on a miss.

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
every port is offered four commands deep until it closes. The hit rate is
one minus the block reads of the window over its leaf operations. The leaf
operations are the STOPs and RESTARTs answered with a leaf status (OK,
STALE, NOT_OWNER or FENCED) and the STARTs answered OK, whose leaf write
follows the response. The reads of slot harvests cannot be told apart at
the ports, so they count as misses. The window also counts the cycles in
which a port was ready and no port was offered a command, which shows
whether the generator kept up.

ThroughputHits steers its traffic to the hit rate of the target. The hit
rate is the bench's own count of block reads on the memory port, as above,
because the specification gives the design no hit statistics. The bench
takes a block as held in the cache from its read on the memory port until
its writeback, keeping the latest CACHE_BLOCKS reads only, because a clean
victim leaves without a write. STOPs and RESTARTs go to timers of three held
blocks, those where the latest STARTs landed first, so that the fourth way
takes the fills. A card that finds no target there for 16 cycles goes to a
timer of any held block, the fourth included, and after 32 cycles to any
live timer. Either step is taken only while the plan below is short of
misses, or for a card that was put back before. Otherwise the card is put
back under the deck, once, and the next card is dealt, so the shares of the
mix stay exact and no unplanned miss is added once the window has all the
misses it needs. A card is put back once only, because the held blocks can
lack a free target for as long as the commands in flight cover them.

Some RESTARTs are aimed at any live timer instead, and these cold RESTARTs
are planned over the rest of the window. The reads still to come are
forecast as one for each cold card in flight and, for every other command
in flight or still to be offered, as many as the other answered commands of
the window caused per command. That rate takes in the misses on held blocks
that a cold fill evicts, the misses of STARTs and the reads of slot
harvests, none of which the bench controls. What the forecast leaves short
of 10% of the window's commands is spread over the RESTARTs still to be
dealt, each of which goes cold with that chance. The test fails when the
window ends more than one point away from 90% hits.

4.2 Conditions
--------------

The conditions of each measurement are listed below.

=================================== ============== ================================================
Measure                             Test           Conditions
=================================== ============== ================================================
command throughput, 90% hits        ThroughputHits 512 timers. STOPs and RESTARTs aimed at three
                                                   blocks held in the cache, and RESTARTs at any
                                                   live timer as needed for 90% hits (section
                                                   4.1). 300 warm-up and 1,500 measured commands.
command throughput, random handles  RandomHandles  1,024 timers. Targets drawn uniformly from the
                                                   live timers. 150 warm-up and 600 measured
                                                   commands.
start latency at 10% and 95% fill   StartLatency   Time held. 128 STARTs on port 0, one at a time,
                                                   each followed by a STOP of a random live timer on
                                                   another port, so the fill holds. Latency runs from
                                                   the command handshake to the response handshake.
burst of 4,096 deadlines on a tick  FillAndBurst   Every slot filled with one deadline while time is
                                                   held, then PRESCALE 1. The drain runs from the
                                                   cycle the deadline is due to the last event write.
expiry timeliness at half load      Timeliness     PRESCALE 384, one command per 32 cycles, STARTs
                                                   and RESTARTs of 1 to 8 ticks, no target due within
                                                   2 ticks, every ring consumed each 2,048 cycles.
                                                   Rounds of 100 warm-up and 1,600 measured commands,
                                                   each started from 1,536 long timers, until 4,000
                                                   events have a deadline inside a measured window
                                                   (at most 9,600 commands, the test fails with
                                                   fewer events). Lateness runs from the cycle in
                                                   which now reaches the deadline to the address
                                                   handshake of the event write.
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

The figures of one run at seed 1 on commit 56f901b, which holds the RTL of
this release, are listed below, each from the target that measures it:
ThroughputHits and RandomHandles from test-top-measure-perf, StartLatency
from test-top-measure-latency, FillAndBurst from test-top-measure-burst,
the pop loop from test-top-measure-pop-loop and the timeliness rows from
seed 1 of section 4.5. In that run every STOP and RESTART of the
throughput windows was answered OK, and the memory answered every read in
200 or 201 cycles.

=================================== ======================== ====================== =========
Measure                             Result                   Target                 State
=================================== ======================== ====================== =========
command throughput, 90% hits        3.95 cycles (97.2 M/s)   4 cycles (96 M/s)      met
command throughput, random handles  15.09 cycles (25.4 M/s)  16 cycles (24 M/s)     met
start latency at 10% fill           9.00 cycles              reference
start latency at 95% fill           9.00 cycles              11.2 cycles (1.25x)    met
burst of 4,096 deadlines on a tick  7.34 cycles (52.3 M/s)   32 cycles (12 M/s)     met
expiry timeliness at half load      99.93% within 2 ticks    99.9% within 2 ticks   met
median lateness at half load        0.28 ticks               2 ticks                met
99.9th percentile lateness          1.79 ticks               2 ticks                met
latest lateness                     2.35 ticks               2 ticks                not a target
pop loop on a cache hit             30 cycles                48 cycles (budget)     met
=================================== ======================== ====================== =========

The hit window ran at 160 block reads against 1,500 leaf operations (89.3%
hits). The first event of the burst was written 234 cycles after its
deadline and the last 30,057 cycles after it. Only the share of events
within 2 ticks decides the timeliness case, and the latest event is given
for information.

The figures of ThroughputHits at three seeds are listed below, each from
``make test-top-measure-perf SEED=N`` on commit 56f901b, with the steering
of section 4.1. The cold cards are the RESTARTs planned cold and the held
cards sent to any live timer, and the cards put back are counted apart.

==== ======================== ========= ===== ===== ====== ===========
Seed Throughput at 90% hits   Hit rate  Block Cold  Put    Stash empty
                                        reads cards back   (cycles)
==== ======================== ========= ===== ===== ====== ===========
1    3.95 cycles (97.2 M/s)   89.3%     160   49    84     352
2    3.77 cycles (101.9 M/s)  89.5%     157   79    0      5,087
3    3.03 cycles (126.7 M/s)  90.9%     137   81    0      4,123
==== ======================== ========= ===== ===== ====== ===========

Every seed ends within one point of 90% hits. The figure follows the hit
rate closely, because each miss at the head of a port's reorder buffer
holds the arbiter's turn at that port for up to 64 cycles (Uglich-TMU
Interface Specification, section 4.4). RandomHandles gave 15.09, 13.93 and
14.50 cycles per command at seeds 1, 2 and 3.

The cost of an owner flush is measured in ``test-top-measure-flush``. Its
figures at seed 1 are listed below.

=================================== ======================== ======================
Measure                             Result                   Target
=================================== ======================== ======================
random handles, other owners alone  14.88 cycles (25.8 M/s)  16 cycles (24 M/s)
same, beside an owner flush         15.49 cycles (24.8 M/s)  reference
ratio beside a flush to alone       1.04                     reference
owner flush over a full heap        29,460 cycles            reference
=================================== ======================== ======================

These figures are from commit 56f901b. Both throughput windows were all
OK. The second ran at 0.963 block reads per command. The flushed owner held
248 of 992 live timers. Its flush was written 2,192 cycles before the
second window opened, was still running when the window closed and was
seen idle 7,236 cycles later. The full-heap flush covered 4,096 timers in
all 512 blocks, 3,352 of them of the flushed owner. It read each block once, and 745 timers of the other owners stayed
live. The SWEEP_STATUS reads were issued back to back and each was answered
in about 4 cycles, which bounds the error of the figure. The target took 166 seconds of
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
operation entered the leaf cache                        1,769  1.18
fill installed                                          164    0.11
operation waited for the other phase                    1,849  1.23
operation refused (RES_RETRY)                           192    0.13
only operations behind an issued one of their block     1,298  0.87
only operations behind a parked one of their block      1,862  1.24
STARTs waited for the stash                             218    0.15
======================================================= ====== ===========

The leaf cache takes an item every other cycle, so an operation that is ready
in the other phase waits one cycle. An operation waits in the window while an
older one of its block is issued or parked, and an operation that reaches a
line still waiting for parked replays is refused and issued again. In that
run STOPs handed over 411 slots and 15 HARVESTs reserved 39, and the stash
was never empty. Of the 455 STARTs, 77 parked on a miss.

4.5 Timeliness
--------------

Timeliness measures the 99.9% figure at half the random-handle load over at
least 4,000 events, because 99.9% of fewer events allows no late event at
all. A round refills the heap to 1,536 long timers and then offers the
traffic of section 4.1 at one command per 32 cycles, with STARTs and
RESTARTs of 1 to 8 ticks. Each RESTART of a long timer makes it short and
each START adds a short one, so a round of 1,600 measured commands lets
about 1,100 events fall due, and a round drains the long timers by about
the same number. Rounds run until 4,000 events have a deadline inside a
measured window, and the test fails if 9,600 commands are not enough. The
rings are consumed every 2,048 cycles, so no START meets its quota.

Besides the share within 2 ticks and the median, 99.9th percentile and
latest lateness, the run prints these figures from the ports:

* Group size: the number of blocks with an event of one deadline, its
  largest value and the deadlines with 13 or more and with more than 16.
* Group time: the cycles from the deadline to the last event of that
  deadline.
* Missed EXPIREs: for each block and deadline with an event, the latest
  read of the block on the memory port before that event. A read started
  at or after the deadline is a miss, a read started before it and answered
  after it was in flight, and a block read earlier and not again was on
  chip. A block evicted and read again after the deadline counts as a miss.

* EXPIREs at the leaf cache: at the nets between the window and the leaf
  cache, each EXPIRE's first pass is sorted by what it found. It joined a
  held fill whose data had returned, waited on a read still open, missed
  (its block was read after it arrived), or found its line.

The runs at three seeds are listed below, each from
``make test-top-measure-timeliness SEED=N`` on commit 56f901b, which holds
the RTL of this release. Lateness is
in ticks and group time in cycles. The EXPIREs of the first table are
counted by block and deadline at the memory port.

==== ======= ====== ====== ====== ====== ======= ====== ====== ====== ===== ====== =======
Seed Within  Median 99.9th Latest Events Largest Groups Missed In     On    Group  Group
     2 ticks                             group   of 13+        flight chip  median longest
==== ======= ====== ====== ====== ====== ======= ====== ====== ====== ===== ====== =======
1    99.93%  0.28   1.79   2.35   4,416  15      24     473    1,091  2,749 262    904
2    99.93%  0.29   1.92   2.51   4,418  17      26     529    1,172  2,662 274    964
3    99.86%  0.31   2.08   2.25   4,414  16      33     595    1,123  2,628 290    864
==== ======= ====== ====== ====== ====== ======= ====== ====== ====== ===== ====== =======

The EXPIREs counted at the leaf cache are listed below.

==== ============= ============== ====== =============
Seed Joined a held Waited on a    Missed Found their
     fill          read in flight        line
==== ============= ============== ====== =============
1    2,736         520            360    697
2    2,705         572            382    704
3    2,644         590            404    708
==== ============= ============== ====== =============

Each run took 4 rounds (6,400 measured commands, 537 ticks of windows,
about 8.2 events per tick). The target is met at seeds 1 and 2, with 3
late events each, and missed at seed 3, with 6 late events where 4 are
allowed. On commit 203f788, whose leaf cache issued waiting reads lowest
miss register first, the same runs gave 100.00%, 99.98% and 100.00% with
0, 1 and 0 late events, and the RTL of this release with only that read
order restored gave 100.00%, 99.98% and 99.93%. With prefetch fills put in
the first class of the read order beside EXPIRE fills, the runs gave the
figures of the table to the event. The late events of seed 3 were not
traced. A group of more than 16 blocks (three at seed 2) is more than one
walk lists, so its further blocks miss. Each run took about 9 minutes of
wall time.

5 Expiry tests
==============

These tests run in ``test_expiry``. They stage an expiry that meets a miss,
a fill error, a fence clear, a flush, a reset or a full pop gate, and they
load the ports while events fall due. The model checks every response and
event as in any other test. The figures and stage records of each run are
printed and kept in ``expiry.txt`` in the run folder.

5.1 Staging an EXPIRE that waits on a fill
------------------------------------------

Time is held (PRESCALE 0) while deadlines are set, so each RESTART gives its
timer an exact deadline. On the measurement build the bench then restarts
timers in eight other blocks until a leaf write of each target block has been
seen after its last command, so the target is no longer held in the cache.
The memory front end answers the next reads of a target block 1,500 to 4,000
cycles late, with OKAY or SLVERR, and time is released. The EXPIRE of the
block is then issued while its fill is outstanding, whether that fill was
opened by the EXPIRE or by the prefetch walk, and each test checks from the
read and response cycles that the case was reached. The model takes the
delayed answer as the memory latency L of the lateness bound (interface
specification, section 5.3). The builds with 64 cache lines cannot be made to
miss from the ports without timers in more than 64 blocks, so there the same
tests run with the blocks resident and check only the outcomes.

5.2 Cases
---------

The cases and the make targets that run them are listed below. The states are
those of the last run of each target at seed 1 on the committed RTL.

=================================== ======================== ========================== =========
Feature or corner case              Test                     Target                     State
=================================== ======================== ========================== =========
16 blocks due on one tick, all      BurstMisses              top-measure-expiry,        passing
pushed out of the cache, then a                              top-d4l2-expiry,
later timer in each block                                    top-default-expiry
fill under a parked EXPIRE answers  ParkedExpireFillError    top-measure-expiry         passing
SLVERR: FENCED, LOST only after the
fence clear, other blocks in order
RESTARTs and STARTs of deadline T   StartIntoParkedExpire    top-measure-expiry,        passing
into a block whose EXPIRE of T                               top-d4l2-expiry
waits on its fill
prefetched block whose timers are   PrefetchMovedOut         top-measure-expiry         passing
stopped or moved out, four other
blocks then fit the cache
owner flush while the owner's due   FlushParkedExpire        top-measure-expiry-races,  passing
timers wait on a fill                                        top-d4l2-expiry,
                                                             top-default-expiry
FENCE_CLEAR while the EXPIRE waits  FenceClearParkedExpire   top-measure-expiry-races   passing
on a fill that succeeds or fails
reset while EXPIREs wait on fills,  ResetParkedExpires       top-measure-expiry-races,  passing
outputs low in reset, a command                              top-d4l2-expiry,
and a register read offered in the                           top-default-expiry
first cycle after it
pop gate full of parked inserts,    GateFullStart            top-measure-expiry-races   passing
START of duration 0 just before a
tick (R23)
START and cold RESTART of           GateSweepAtTick          top-measure-gate           passing
duration 0 or 1 in each cycle
around the tick of a due timer,
PRESCALE 1 to 3 (R27)
short timers at the full rate of    SaturationTimeliness     top-measure-expiry-load    passing
every port, lateness of events
random short timers with misses,    RandomShortTimers        top-measure-expiry-random, passing
slow event write responses, random                           top-d4l2-expiry,
memory ready and a ring write error                          top-default-expiry,
                                                             top-d64l3-expiry,
                                                             top-p1o1-expiry,
                                                             top-pnr-expiry
16 missing blocks due on one tick   HeavyTick                top-measure-group          passing
under full command load, every
event within 2 ticks
24 missing blocks due on one tick,  WideTick                 top-measure-group          passing
every event within 2 ticks
group of 10 misses under            GroupBeyondHeldMshrs     top-measure-group-races    passing
saturating command misses, blocks
of T + 1 prefetched meanwhile (E8)
RESTART of duration 0 into a block  RestartAfterPop          top-measure-group-races    passing
whose EXPIRE of T has just run,
group still outstanding (E9)
owner flush and fill SLVERR of one  GroupFlushFence          top-measure-group-races    failing
block during a group of 8 blocks
=================================== ======================== ========================== =========

BurstMisses restarts a first timer in each of 16 blocks to one deadline and a
second timer 3,000 ticks later, pushes the blocks out, and releases time at
PRESCALE 1. The pop rate is the time from the deadline to the last event of
the burst, divided by the number of blocks. The d4l2 build has only four
blocks, so the test uses all four there.

StartIntoParkedExpire fills every slot of the heap first and stops three
timers of the target block, so the STARTs sent in the tick of T can only take
slots of that block. They are sent with two RESTARTs of the block's timers to
durations 0 and 1, within the tick in which the EXPIRE of T waits on its
fill. Every one of these timers must fire, in deadline order.

PrefetchMovedOut sets the timers of one block three ticks out at PRESCALE
384 and pushes the block out of the four-line cache. Once the prefetch walk
has read the block, a STOP and RESTARTs move its timers 20 ticks out, and 160
RESTARTs then go round four other blocks. With the moved block's line free,
the four blocks fit the cache and at most one read each can follow (at most
six reads are allowed). A line still protected would leave three lines to the
four blocks, and about one read per command.

FenceClearParkedExpire writes FENCE_CLEAR of the failing block first and of
the other block second, while both EXPIREs wait. The second write is
answered only when the first clear has left the window (interface
specification, section 8.1), which is after the failing fill. The first
clear entered the window before the fence, so it changes nothing and the
block stays fenced until a later clear.

GateFullStart sends 64 RESTARTs to timers of 16 blocks whose fills are held
for 4,000 cycles, so that every pop-gate entry is held, then offers a START
of duration 0 on the last port six cycles before a tick, two ticks before a
timer of another block falls due. The model fails the run if the START's
event follows the events of the later deadline.

GateSweepAtTick starts 960 long timers and, at PRESCALE 1, 2 and 3 in turn,
restarts a timer of a full block to a deadline T about 400 cycles ahead and
reads T from ROOT_DL once the root shows the timer's slot. A START, or a
RESTART of a timer in a block that the cache does not hold, is then sent on
port 1 with duration 0 or 1, one run for each cycle from two ticks and a
cycle before the tick that brings ``now`` to T to one tick after it. The
START goes to another block, because the due timer's block is full, and the
RESTART waits for its fill, so its insert reaches the root about 200 cycles
after it is accepted. The tick is known to a few cycles only and the
deadline is fixed some cycles after acceptance, so a first START of
duration 0 at each PRESCALE measures the shift of the sweep. A START after
each run refills the slot that the due timer left. Besides the
model's checks, an insert whose event deadline is earlier than T must have
its event written first, and at each PRESCALE the START and the RESTART of
duration 0 must each have met a deadline of T - 1 and of T. That is the
order of R27 in the design review record, where the gate may act a cycle
late (interface specification, sections 5.3 and 11.1, C7).

SaturationTimeliness starts 512 long timers, then offers the traffic of the
timeliness measurement (section 4.1, STARTs and RESTARTs of 1 to 8 ticks,
no target due within 2 ticks) at full rate on every port with PRESCALE 384.
Lateness runs from the cycle in which now reaches the deadline to the
address handshake of the event write. Besides the model's bound on every
event, the test fails if no EXPIRED event is written while the window is
open, which is how a stall of expiry behind saturated ingress would show.

RandomShortTimers runs 1,200 commands of durations 1 to 120 ticks (60% under
64) at PRESCALE 8 over up to eight owners, with ready at 70% on every memory
channel, 40 cycles of jitter, 300 extra cycles on 30% of event write
responses, and one SLVERR on the event writes of the last owner. The failed
owner is flushed at the end.

5.3 Groups of one deadline
--------------------------

When the root decides a deadline T, every block that shows T is popped as a
group, and no later deadline is decided until the group has ended. The
group tests stage blocks of T with time held, as in section 5.1: 1,024 long
timers are started over the 64 owners, one timer in each chosen block is
restarted to T, and the chosen blocks are pushed out of the four-line cache.
The test fails if a chosen block is still held. Time is then released at
PRESCALE 384. Besides the model's checks of every event, each test below
counts the events of T, and the first three require every event of T to be
written within 2 ticks (768 cycles) of the cycle in which ``now`` reaches T.
The reads of the chosen blocks on the memory port show which EXPIREs found
their block on chip. The traffic of HeavyTick and GroupBeyondHeldMshrs is
the random-handle mix of section 4.1 at the full rate of every port, four
commands deep, with long durations and no target in a chosen block.

The tests and what each checks beyond the model are listed below.

======================== ===================================================
Test                     Stimulus and check
======================== ===================================================
HeavyTick                16 blocks of T under full command load. Every event
                         of T within 2 ticks.
WideTick                 24 blocks of T, more than the 16 EXPIREs that can be
                         outstanding, no commands. Every event of T within 2
                         ticks.
GroupBeyondHeldMshrs     10 blocks of T and 4 of T + 1 under full command
                         load, whose misses hold the MSHRs that commands may
                         take. Every event of T and of T + 1 within 2 ticks
                         of its deadline. More than two blocks of T must be
                         read after T, and a block of T + 1 must be read
                         before the last event of T, or the case was not
                         reached.
RestartAfterPop          A held block with a timer of T, three blocks of T
                         whose fills are answered 1,000 cycles late, and a
                         timer of T + 1. When the held block's event is
                         written, a RESTART of duration 0 goes to another
                         timer of that block. It must be answered while a
                         slow block of T is still waiting, and its timer
                         must fire exactly once with deadline T, ahead of
                         T + 1 by the model's order check.
GroupFlushFence          8 blocks of T with two timers each, of owners 0 and
                         1, at PRESCALE 64. Owner 1 is disabled before T and
                         flushed at T, and the next read of the highest
                         block of the group, the last that a walk lists
                         before T, answers SLVERR. Owner 0's timers outside
                         the fenced block fire, owner 1's fire or are
                         flushed, the fenced block's timers stay live until
                         its clear and owner 0's then end LOST, and a timer
                         of T + 3 fires.
======================== ===================================================

5.4 Results
-----------

The figures of the last run at seed 1 are listed below.

=================================== ============================================= ==========================
Measure                             Result                                        Make target
=================================== ============================================= ==========================
pop rate, 16 missing blocks due     73.6 cycles per block, first event 233 and    test-top-measure-expiry
on one tick                         last 1,177 cycles after the deadline
events due while every port is      median 17.9 ticks late, 99th percentile 30.1, test-top-measure-expiry-load
full (PRESCALE 384)                 largest 30.1, none within 2 ticks
inserts around the tick of a due    99 runs at seed 1: 10, 16 and 22 for each of  test-top-measure-gate
timer, PRESCALE 1, 2 and 3          START and RESTART at PRESCALE 1, 2 and 3,
                                    and a first run at each. Insert deadlines
                                    from T - 2 to T + 3, every event of a
                                    deadline before T written first
=================================== ============================================= ==========================

The group tests of section 5.3 gave the figures below at seed 1 in the last
full run of ``make ci`` on this release, with group enumeration and 16 pops
outstanding. The times run from the cycle in which ``now`` reaches T to the
last event of T, against the bound of 768 cycles.

======================== ============================================== ===========================
Test                     Result                                         Make target
======================== ============================================== ===========================
HeavyTick                16 blocks, 13 read after T and 4 before it,    test-top-measure-group
                         last event 406 cycles after T, 196 commands
                         answered meanwhile
WideTick                 24 blocks, 20 read after T and 4 before it,    test-top-measure-group
                         last event 576 cycles after T
GroupBeyondHeldMshrs     10 blocks of T, 6 read after T, last event     test-top-measure-group-races
                         332 cycles after T. All 4 blocks of T + 1
                         read before that, last event of T + 1 70
                         cycles after T + 1
RestartAfterPop          RESTART answered 19 cycles after the held      test-top-measure-group-races
                         block's event, with the 3 slow blocks of T
                         waiting. The restarted timer fired 633
                         cycles after the event, with deadline T
GroupFlushFence          flush written 4 cycles after T, the fenced     test-top-measure-group-races
                         block read 48 cycles after T and fenced 249
                         cycles after T. Of the other timers of T, 7 of
                         owner 0 fired, and 4 of owner 1 fired and 3
                         were flushed
======================== ============================================== ===========================

On the RTL before group enumeration, with at most 8 pops outstanding and no
MSHR priority for EXPIREs, HeavyTick failed with its last event 964 cycles
after T, and WideTick and GroupBeyondHeldMshrs took 698 and 716 cycles.

In every run of GateSweepAtTick the deadline followed the acceptance cycle
with the same shift of 5 cycles from the latest cycle that the bench allows
for the tick, at every PRESCALE, for both STARTs and RESTARTs. The RESTARTs
of duration 0 accepted in the last tick before T went to blocks that the
cache did not hold when they were chosen, and their events were still
written before the due timer's. The target took 137 seconds of simulation
on a loaded machine.

In the saturation run 800 commands were answered at one per 12.9 cycles, at
0.748 block reads per command, and 127 events fell due in 27 ticks (about
4.7 per tick). Of those, 83 were written before the last response of the
window. The model's bound held for every event, so expiry kept going under
full load, but the lateness is far from the two ticks that the specification
targets at half load. The 99.9% figure is printed as missed and does not
fail the test, because the target applies at half load only.

GateFullStart passed at seed 1 in a run of test-top-measure-expiry-races on
this release. On an earlier release the START was accepted at tick T - 2 and
its event, of deadline T - 2, was written after the event of a resident
timer of deadline T (design review R23).

On a loaded machine the targets took about these wall times, compile
included: test-top-measure-expiry 4 minutes, test-top-measure-expiry-races
2 minutes, test-top-measure-expiry-load 3 minutes, test-top-measure-expiry-random
2 minutes, test-top-default-expiry 1.5 minutes, and test-top-d4l2-expiry,
test-top-d64l3-expiry, test-top-p1o1-expiry and test-top-pnr-expiry about 1
minute each.

5.5 Next-group prefetch
-----------------------

Between groups the root lists every block of the next deadline and the leaf
cache holds their fills until the EXPIREs join them (unit rules, sections
3.4 and 4.6). The tests below run in ``test_prefetch`` on the measurement
build. They stage blocks as in section 5.3 and follow each EXPIRE at the
nets between the window and the leaf cache: an EXPIRE whose block's fill
data had returned when it parked found its block held, one parked on a read
still open found it in flight, one whose block was read after it arrived
missed, and one answered at once found its block on chip.

============================= =====================================================
Test                          Stimulus and check
============================= =====================================================
HeldTick                      11 blocks of T, none in the cache, with every port
                              kept full of RESTARTs that miss on at most three
                              blocks at a time (E12). Each block is read once
                              and before T, every EXPIRE finds its block held or
                              on chip, and the last event of T is written within
                              150 cycles of T, the top of the budget of a held
                              group (descent, installs and markers).
GroupEventBackpressure        10 blocks of 7 timers of T (12 at full size), event
                              write responses held back 1,500 cycles and up to 8
                              command misses at a time (R38). EXPIREs must be
                              refused for event room for at least 256 cycles,
                              and no block of the group is read again between
                              its EXPIRE's arrival and its last event.
PrefetchBehindFailedWriteback A dirty block with one timer due soon is evicted.
                              Its writeback is answered SLVERR only after the
                              block's prefetch has been asked for (E13). The
                              fenced block is not read, a STOP of the timer is
                              answered FENCED, and after software zeroes the
                              block its fence clear leaves the timer ended by
                              exactly one LOST event.
RandomNextGroups              Random commands at PRESCALE 384 with deadlines 1 to
                              4 ticks out on every shipped build, so that groups
                              form on most ticks and STOPs and RESTARTs meet
                              blocks whose prefetch is under way. The model
                              checks order, exactly one end of every timer and
                              the leaf. The 64-line builds read few blocks, so
                              there the case checks order more than holds.
============================= =====================================================

HeldTick and PrefetchBehindFailedWriteback run in ``test-top-measure-held``
and ``test-top-measure-prefetch-fence``, GroupEventBackpressure with HeldTick,
and RandomNextGroups in ``test-top-<build>-prefetch-random`` for every build.
On the RTL before the next-group prefetch, HeldTick failed: 4 of the 11
blocks were read before T, 7 EXPIREs missed and the last event was written
336 cycles after T. The other three cases passed there. With the walk of the
next deadline and the held fills, the 11 blocks were all held, but the last
event came 174 cycles after T, because each EXPIRE that only joined its
hold kept the leaf cache's event emitter for about 6 cycles. An EXPIRE that
is not executed at its tag-stage verdict now frees the emitter there, and
the last event comes 146 cycles after T. The tail is the 11 executing
replays at about 8 cycles each.

5.6 Service under scarce memory
-------------------------------

The tests below run in ``test_service`` on the builds named. A miss is a
STOP or RESTART of a never-used handle: a slot that no START has taken, with
a generation of 0x800 or more, so it answers STALE after its block is read.
The memory front end holds ``arready`` low while the cap on open reads is
reached. Besides the model's checks of every response and event, each test
checks what is listed.

============================= =====================================================
Test                          Stimulus and check
============================= =====================================================
ScarceReads                   4 owners, PRESCALE 2, every port offering in 60% of
                              cycles for 10,000 cycles: 35% misses on blocks 0 to
                              999 (70% STOP), the rest STARTs of up to 800 ticks,
                              STOPs and RESTARTs of live timers at 45 to 20 to 30,
                              with a few faulty, stale and foreign commands. Reads
                              take 20 to 90 cycles with 4 open at most (2 and 6 in
                              the -2 and -6 targets), write responses 5 to 40.
                              Every command answered, every event within the
                              lateness bound.
ExpiryBehindMisses            6 groups of 2 blocks with one timer each, due 192
                              ticks apart at PRESCALE 16 and pushed out of the
                              cache, with misses on every port in every cycle,
                              reads of 100 to 300 cycles and at most 8 reads
                              open. Every event within the lateness bound, which
                              a group this small keeps near 1,024 + 4L.
WeightedShares                WRR_WEIGHT 0x11111113, every port offering in every
                              cycle STOPs of one of 16 resident slots with a wrong
                              generation, ``m_rsp_tready`` high, for 1,200 cycles.
                              Port 0's responses are taken throughout, so it is
                              never passed over.
EqualShares                   Weight 1 on every port, ports 2, 4, 5, 6 and 7
                              offering as above, port 5's commands misses read in
                              300 cycles with 16 open. Port 5's responses come in
                              bursts, mostly less than 64 cycles apart, so it
                              keeps its turn while it waits for room between them.
GroupUnderMisses              50 blocks with one or two timers, taking 10
                              deadlines 20 ticks apart in turn, pushed out of the
                              cache, PRESCALE 4, PREFETCH_LEAD 600, reads of 150
                              to 250 cycles with 16 open, every port offering
                              misses in 60% of cycles with RESTARTs of live timers
                              to far deadlines among them. No checker assertion
                              fires. Reads of the groups' blocks are counted.
============================= =====================================================

In GroupUnderMisses each group runs past the next deadline, so the next
group is decided while the prefetch reads of its blocks return, and held
prefetch fills are given up to commands and EXPIREs that wait for a miss
register. Both cases log the issue and return of every read of their blocks,
with the read ID and the block's due cycle. The group sizes, deadlines,
spacing, lead, miss share and read cap can be changed through the
environment (``UTM_DUE_*``, ``UTM_GROUP_*``, ``UTM_PREFETCH_LEAD``,
``UTM_MISS_RATE`` and ``UTM_CAP_SCHEDULE``).

On release 1.2 (commit 602aa12) both cases fail, at seeds 1 to 4 each, and
GroupUnderMisses passes at seed 5. At seed 1 in ExpiryBehindMisses the two
blocks due at cycle 12,095 were not read at all in the 2,753 cycles that
followed, while command fills went on, and the timer 0x0010456a was still
without its event past its bound of 2,336 cycles. At seed 1 in
GroupUnderMisses block 7853, due at cycle 19,359, was read with ID 9 from
cycle 19,596 to 19,814, its EXPIRE reached the leaf cache one cycle after
the data, and the block was read again with ID 0 from cycle 19,836 to
20,084. The leaf cache checker's ``a_hidden_parked`` fired at cycle 20,088,
as the data of the next read (block 4872) returned behind that second fill,
and the simulator exited with 1. On the RTL of version 1.3 both cases
pass at seeds 1 to 4, and so do the three ScarceReads targets and the share
tests at seed 1, which fail on release 1.2.

The share tests check every grant against the round-robin rule. Each busy
port keeps ``s_cmd_tvalid`` asserted, so once its queue is full (a cycle
with ``s_cmd_tready`` low) it accepts in exactly the cycle after each of its
grants, and the grant order is read from the acceptances once every busy
port's queue has filled. The model keeps the set of arbiter states (last
port granted and its run so far) that agree with the grants seen, starting
from every state. A grant must go to the port whose turn it is, and may pass
over that port, and each following busy port in turn, only when in the cycle
before the grant its ``m_rsp_tvalid`` was asserted with ``m_rsp_tready`` low,
or when none of its responses was taken in the 64 cycles before the grant.
The specification gives no depth for the room a port has for its responses
and no count of commands that fill it, so the bench cannot tell whether a
passed port waited for room, and either case alone is taken as enough. A
pass-over of a port that still has room, in one of these two cases, is
therefore not caught. Each run reports the grants that passed over a port
and those that came after a pause of 8 cycles or more at the turn of a port
that could not be passed over.

On release 1.2 of the RTL, which passes over a port as soon as it waits
for room for its responses, both cases fail on the default build and
WeightedShares fails on the d4l2 build. WeightedShares fails at cycle 1,550
(cycle 774 on d4l2), where port 1 is granted in the turn of port 0, whose
last response was taken at cycle 1,512 (772). EqualShares fails at cycle
1,702, where port 6 is granted in the turn of port 2, answered at cycle
1,665, because that release is slow enough for the hit ports to wait for
room too. With the check narrowed to port 5 in a trial run, not kept, it
failed at cycle 1,827, where port 7 was granted in the turn of port 5,
answered at cycle 1,824. On the current RTL both cases pass on every build,
and in EqualShares the grant waited 12 times at port 5's turn with a
response of port 5 taken in the 64 cycles before. Each case takes under 20
seconds on the simulator.

The tests run in ``test-top-default-scarce-reads`` (-2, -6), ``test-top-default-expiry-misses``,
``test-top-default-shares``, ``test-top-d4l2-shares`` (WeightedShares only,
because that build has no block outside the cache) and
``test-top-default-group-misses``. Under ``UTM_FULL=1`` ScarceReads offers
20,000 cycles of traffic and the group tests wait up to 80,000 cycles for
the group's timers to end, against 40,000 in CI.

6 Hot blocks, certain fences and resets
=======================================

6.1 Tests
---------

The tests below crowd the traffic onto a few leaf blocks, force the fence
orders that a START could otherwise meet only by chance, and reset the block
while expiry is busy. The states are those of the last run of each target at
seed 1 on the committed RTL.

=================================== ====================== ===================== =========
Feature or corner case              Test                   Target                State
=================================== ====================== ===================== =========
hot blocks: runs of commands on one HotBlocks              top-measure-hot,      passing
handle and pairs on one block,                             top-d4l2-hot,
response and memory back-pressure                          top-default-hot
hot blocks with fill errors,        HotFillErrors          top-measure-hot,      passing
commands on frozen timers, fence                           top-d4l2-hot,
clears                                                     top-default-hot
reset with hot traffic in flight,   HotReset               top-measure-hot,      passing
transfers during reset and in the                          top-d4l2-hot,
first cycle after it                                       top-default-hot
START whose leaf write meets a      StartInFencedBlock     top-measure-fences    passing
fill error: LOST, then its slot
handed out again
STARTs ordered behind a clear of    StartBehindClear       top-measure-fences-   passing
an open block that a writeback                             behind
error fences: every one LOST
fence clear and STARTs around a     FenceClearRace         top-measure-fence-    passing
fill error (R25 of the design                              race-a, -race-b
review)
FENCE_CLEAR entered behind a STOP   ClearAheadOfWriteback- top-measure-fences-   passing
that waits on a writeback which     Error                  ahead
then fails: block stays fenced,
START LOST once, second clear
unfences (PM-10)
reset with EXPIREs waiting on       ResetExpiryFull        top-measure-reset     passing
fills and back-to-back commands
on one block, transfers during
reset and in the first cycle after
rst_n falling in mid-cycle with     ResetAssertOutputs     top-measure-reset     passing
response and memory valids held
high: every handshake output low
1 ns later
=================================== ====================== ===================== =========

Sections 6.3 and 6.4 describe the two fence cases.

The wall time of each target on a loaded machine is listed below. The
measurement targets are timed again, on a busier machine, in section 2.

======================== =========
Target                   Wall time
======================== =========
test-top-measure-hot     274 s
test-top-d4l2-hot        212 s
test-top-default-hot     175 s
test-top-measure-fences  1,323 s
test-top-measure-reset   237 s
======================== =========

6.2 Hot-block traffic
---------------------

The generator aims 85% of its STOPs and RESTARTs at the three blocks that
hold the most live timers, chosen again every 64 commands. A quarter of
them come as runs of two or three commands on one handle, sent back to back
on the handle's port (RESTART RESTART, RESTART STOP, STOP STOP, STOP
RESTART, RESTART RESTART STOP), and 15% as pairs on two handles of one
block, sent on two ports in the same cycle. Of the other commands, STARTs
are 30%, and 4% go to ended handles and 3% come from another owner. Eight
owners take part with a quota of 48 each. At PRESCALE 4, 60% of the
durations are 0 to 60 ticks, so timers of the hot blocks fall due while
commands on them are in flight.

HotBlocks withholds ready on every response port in half of the cycles,
and on the memory's address, write data and read address channels in half
of the cycles with up to 40 cycles of added response delay, so event writes
and fills wait as well. On the measurement build HotFillErrors fails a
tenth of the reads of the hot blocks, up to two, while a tenth of the STOPs
and RESTARTs go to frozen timers. The d4l2 and default builds hold every
block that this traffic touches in their cache and read each block once, so
there two of the first reads fail, and the fenced blocks hold no timer yet.
Every fence is cleared at the end. HotReset runs the traffic
with response and memory back-pressure and resets the block twice in the
middle of it (section 6.5).

6.3 STARTs that certainly meet a fence
--------------------------------------

The block chooses the slot of every START, so StartInFencedBlock,
StartBehindClear and FenceClearRace first start a timer in every slot of
the measurement build (4,096 timers, 64 per owner, time held) and then stop
timers of one block. The slots of that block are then the only free ones,
and every START must take one of them. The bench writes the block back by
restarting timers of other blocks until its writeback is seen, so that its
next access must read it.

StartInFencedBlock fails that read. The START that issues it must answer OK
with a slot of the block and then end as a LOST event with its deadline,
owner and tag, before any fence clear. After the clear the heap is filled
again, which hands out the START's slot once more, and the model requires
the generation after the LOST one (section 3.4 of the interface
specification). The LOST START writes its own generation into its entry
in memory, so the refill hands the slot out with the next one.
StartBehindClear repeats the late-fence order of section
3.4 with four free slots in the block, and all four STARTs sent behind the
clear must take one of them and end LOST.

6.4 Fence clear around a fill error
-----------------------------------

FenceClearRace runs nine rounds, each on a fresh full block. A round frees
six slots of the block, writes it back and fails its next read, which the
first START's leaf write issues. The error response returns 200 cycles
after the read address, so the bench can place its writes against it. It
writes FENCE_CLEAR of the block at an offset from the error of -6 to +8
cycles, and the five other STARTs one per cycle from two cycles before the
write. A clear that enters the window before the fence changes nothing and
the fence stays. A clear that enters after it must read the block again,
deliver every ARMED entry as LOST and unfence the block, and a START that
took one of the block's reserved slots before the allocator dropped them
must end as a LOST event. The model accepts either judgement for a clear
whose write was issued before the error response and answered after it,
and takes the one that happened from whether the block was read again
within 1,500 cycles. A clear whose write was issued in the cycle of the
error response or later must read the block, because the fence takes
effect at the error (section 11.1 of the interface specification, C12). The
test requires both judgements among its rounds, so the offsets straddle
the fence. The rounds run in two targets side by side, which pick their
offsets through ``UTM_RACE_OFFSETS``: test-top-measure-fence-race-a takes
+1, +3, +6, 0 and -6, and test-top-measure-fence-race-b takes +2, +4, +8,
-2 and -6. A clear at -6 is answered before the error, so it must be judged
before the fence, and it runs in both halves, because each half makes the
same check of both judgements. A clear at -2 is answered after the error
and may take either judgement.

The outcomes of a run at seed 1 on an earlier release, made before the
rounds were split over two targets, are listed below. The write of
FENCE_CLEAR was answered five cycles after it was issued in every round.

====== ============================= ========================= ================
Offset Clear issued, from the error  Clear judged              STARTs
====== ============================= ========================= ================
-6     7 cycles before               before the fence          5 OK, all LOST
-2     3 cycles before               before the fence          5 OK, all LOST
0      1 cycle before                before the fence          5 OK, all LOST
+1     in the same cycle             before the fence (fault)  5 OK, all LOST
+2     1 cycle after                 before the fence (fault)  5 OK, all LOST
+3     2 cycles after                after the fence           5 OK, all LOST
+4     3 cycles after                after the fence           4 OK, 1 FULL
+6     5 cycles after                after the fence           2 OK, 3 FULL
+8     7 cycles after                after the fence           5 FULL
====== ============================= ========================= ================

The first START of every round ended LOST as well. Every START answered OK
took a slot of the block and ended as a LOST event, also at +3, where the
clear entered the window after the fence while the STARTs around it still
took reserved slots of the block. Whether one of them took its slot in the
cycles between the fence and the drop of the reserved slots cannot be seen
at the ports, so the sweep makes the case of R25 likely but not certain.
From +4 on, STARTs found the reserved slots dropped and no FREE entry left
and answered FULL. Each round fills the heap again afterwards, and the
model checks the generation of every slot that the refill hands out
(section 6.3).

6.5 Reset in mid-operation
--------------------------

ResetExpiryFull starts 1,024 timers (16 per owner) with time held, due
over 40 ticks, and then runs time at PRESCALE 16 with the four-block cache,
so most EXPIREs miss and the prefetch walk runs. Meanwhile RESTARTs go back
to back, two at a time, to the block with the most timers. The block is
reset once at least six leaf reads are open and events are being written,
in the first round after 8 events and in the second after 128.

While reset is held, the bench offers a command on every port and a
register read and write. Every ready and valid output of the block must be
low from the second cycle of reset. In the first cycle after release the
bench offers a register read, which must return the ID, and a START on
port 0, which must not be taken before ENABLE is set and must then answer
OK. The handles of the old timers must answer STALE, and traffic then runs
to quiescence. HotReset makes the same checks at its two resets.
7 Coverage
==========

7.1 Line and branch coverage
----------------------------

``make coverage`` runs the unit benches and the functional top-level cases
of the d4l2 build on Verilator with line and branch coverage, merges the
runs and writes the figures per unit and the uncovered lines of each unit
to ``build/coverage/report.txt``. Branches are the if, else, case and
ternary points that Verilator counts. The bound checkers are left out of
the figures, and every other exclusion is listed with its reason in
``dv/coverage/exclusions.csv``. The target fails below 90% of lines or of
branches, and fails when any run fails, because a failed run leaves a
partial count. The figures are given in the README.

These runs are the only runs of their cases in ``make ci``: a case on the
coverage list does not run again on the simulator (section 10). Every unit
bench on the list runs every case, at two geometries, the smallest and that
of its mutant runs (``COVERAGE_UNITS`` in ``dv/coverage/coverage.mk``). The
leaf cache also runs at D = 32, the smallest D at which a block is written
back in several data beats. The window benches run at D = 4, LEVELS = 2
only, because the window holds the same 74 entries at every geometry and
each window model takes about 13 minutes of processor time to build.

The same cases took 2.5 times as long on Verilator with coverage as on the
simulator in the last full run before this arrangement (528 cases, 3,531 s
against 1,411 s, both on a loaded machine), and each top-level build adds a
model that took 6 to 9 minutes to build. The coverage list therefore holds
the top-level cases of one build, d4l2, the smallest whole design:

============ ===================================================================
Module       d4l2 cases under coverage
============ ===================================================================
test_top     Statuses, StaleAfterReuse, FullOccupancy, TickWrap, FailedInserts,
             RandomTraffic
test_expiry  StartIntoParkedExpire, FlushParkedExpire, ResetParkedExpires,
             BurstMisses
test_faults  NowWriteInFlight, FlushExpiryRace
test_hot     HotReset
============ ===================================================================

Every other top-level case runs on the simulator, with the assertions of
the bound checkers and the unique and priority case checks on. In the last
full run before this arrangement the unit benches alone reached 3,836 of
3,837 lines and 1,513 of 1,514 branches, and with the d4l2 cases above every
line and branch. The cases of the measurement and default builds, which
were on the list until then, added no line or branch.

No case was left off the list because Verilator cannot run it. The reference
model self-test (test-top-model) runs no RTL.

The model of each build is compiled once and shared by every run of that
build. Its C++ is compiled file by file under the job limit of the run,
because Verilator by default joins about fifty files into each compile unit
and gcc took over ten minutes on one such unit of the top level. The run-time
library of Verilator is compiled once for all cocotb models. The window and
top-level runs, whose models take longest to build, run in a make of their own
beside the unit runs, so that their runs start as soon as their models are
built. The top-level model does not count ``utm_order_deps.sv``, whose pair
matrices hold one process per pair of window entries (2,701 pairs) and made up
70% of the coverage points of a top-level model. The window's unit benches
have the same number of entries and count that file in full. Verilator checks
unique and priority case from time 0, on register values that the reset has
not yet reached, so these checks are off in coverage mode for the unit
benches and are made by the simulator runs of ``make regress``. The d4l2
top-level model keeps them, and its coverage cases pass with them.

7.2 Cover points
----------------

The top-level bench samples the cover points below with cocotb-coverage and
writes their hits into each run folder, on Verilator and on the simulator
alike. ``make coverage`` adds them up over every top-level run of both shares
of the CI into ``build/coverage/cover_points.txt`` and fails when a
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

7.3 Leaf cache view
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

7.4 Watchdogs
-------------

Every test ends by a cycle watchdog of its own bench, whatever the RTL does.
The unit tests take theirs from ``dv/common/watchdog.py``: the cocotb test
fails once the clock has run the test file's WATCHDOG_CYCLES, and the random
benches start the same watchdog with their cycle limit. The top-level bench
counts cycles in its clock loop. The SystemVerilog RAM and reset benches end
in ``$fatal`` after twice their stimulus length.


8 Protocol model and expiry review cases
========================================

These tests turn the pipeline model's counterexamples (Uglich-TMU Protocol
Models, cases PM-17 to PM-19) and the findings R28 to R30 of the Uglich-TMU
Design Review Record into top-level runs. They are in ``test_models`` and
run on the measurement build, and ZeroDurationAtTick on the d4l2 build as
well. The model judges every response and event as in any other test, and
each test adds the checks listed below.

8.1 Placing a cold due block
----------------------------

The slot of a START is chosen by the block, so the tests take timers that
are already live. A due block is made by a RESTART of one of its timers to
a deadline 24 ticks ahead, placed at least 64 cycles from a tick so that
the model knows it exactly. The bench then restarts timers in twelve other
blocks until the block has left the cache (read through the cache view).
Two blocks of lower number get the same deadline. At PRESCALE + 456
cycles before the tick, earlier than the walk asks for any block of the
deadline (PREFETCH_LEAD, 320 cycles at reset), the memory's read latency
is raised to 1,200 cycles and twenty RESTARTs of other cold blocks are
sent on ports 1 to 7, so every command miss register stays open over the
tick and a prefetch of the three blocks returns its data only after it.
These margins were set for the walk of the four earliest blocks, which
fetched them one tick plus 256 cycles ahead. The walk of the next deadline
asks later, with the slow reads already in force. Whether each run still
reached a cold block at the tick on the new walk was not checked apart
from the cases' own checks. The command under test is sent on port 0.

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

8.2 Cases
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
PM-18 (R27)                ZeroDurationAtTick. The event of     top-measure-models,        passing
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

8.3 Results
-----------

The figures below are from the runs of the table above. PM-17 and PM-19 log
the acceptance cycle of each run relative to the latest cycle at which the
tick can fall.

========================== ====================================================
Run                        Result
========================== ====================================================
PM-17                      STOP answered OK in all 23 runs, from 7 cycles
                           before the tick to 97 after it
PM-18                      passing since ingress fixes the deadline with
                           the gate entry. Before that fix the first run at
                           PRESCALE 1 put the START 1 tick before the root
                           (deadline 6602 against 6603) and its event was
                           written after the root's. The per-run figures of
                           the passing runs are not recorded here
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
busier one. test-top-measure-expiry-review took 3 minutes.
test-top-d4l2-models was timed only while its test still failed early, so
no time of its passing run is given.

9 Proofs
========

``make formal`` runs SymbiYosys on the window and the allocator at D = 4 and
LEVELS = 2, and on the notice rate of the leaf cache at the same size. The
harnesses ``formal/utm_order_props.sv``, ``formal/utm_alloc_props.sv`` and
``formal/utm_lcache_props.sv`` are bound into the units. The window is cut to
2 shared and 2 EXPIRE entries, and its environment answers leaf operations
in issue order with a DONE, PARKED or RETRY result and holds at zero the
payload that the window only copies. Every size in the window harness
follows the package (WIN_EXPIRE among them), so a change of those constants
needs no edit of the harness.

The allocator's environment is a model of every leaf slot (FREE, ARMED or
RESERVED) from which harvest results, STOPs and expiries are drawn. Fence
notices slow the solver several times over, so some allocator jobs leave
them out. One job without sweep reads and STOPs reaches two harvests and an
eviction. With ``UTM_FORMAL_EARLY_CLEAR`` the leaf model may also run the
fence clear of a block before the allocator has heard of its fence, which
frees the block's RESERVED slots for later harvests. That is the fence race
of the design review (R32) as the allocator sees it. The window executes
the harvests of a block taken before its fence clear ahead of the clear and
takes no new one while the clear is held (a_harvest_behind_clear), so the
leaf model keeps to that order. No harvest of the block is open at an early
clear, and every harvest that the allocator stopped counting at a fence
notice has been answered by the unfence notice of its block.

The leaf model never sends more count and fence notices than the
allocator's change queue of 16 places can hold. The checker asserts the
same of the real leaf cache (a_change_room) in every bench that binds it.

The progress job (alloc_progress, with ``UTM_FORMAL_PROGRESS``) keeps the
leaf model to two more rules of the leaf cache. Its count and fence notices
keep to the leaf cache's rate, at most one in a cycle and none in the cycle
after one, because the items that send them enter its pipeline every other
cycle. The job lcache_rate proves that rate on the leaf cache itself, with
every input free, and the leaf cache's checker asserts it in every bench
(a_notice_single, a_notice_rate). Its line notices show the FREE counts of
the leaf, so a line that the allocator holds resident with FREE entries is
of an open block with FREE entries. No job proves this second rule, and the
proof of a_progress is conditional on it. It follows from three assertions
of the leaf cache's checker, which is on in every bench (a count notice comes
with its line's notice, which shows the block resident, a_count_line; that
notice's count is the last one shown for the line plus the change,
a_count_shown; a block is fenced only while no line holds it,
a_fence_no_line), and from software zeroing the leaf region before ENABLE
(Uglich-TMU Interface Specification, section 9), which makes every block
installed from memory show the count that the tree was initialized with
and has kept since. The leaf benches load blocks with ARMED entries, so that
last step is not checked in them. The five assertions were added with this
job and have run in test-lcache_d8_c4 and test-lcache_random_d8_c4, which
passed, but not yet in the top-level tests.

A property is proved when k-induction (smtbmc) or abc pdr closes it from
every state, and bounded when only bounded model checking from reset has
run to the stated depth. Where k-induction needs it, the harness adds
invariants, each a one-expression assertion proved in the same job as the
properties it supports. A job may also assume an assertion that another
job proves on its own, which is sound because that job does not assume
anything in return. An assumption that no job proves makes the result
conditional, and the tables say so. Every bounded job also checks the
invariants from reset to its depth, except a_stash_order and a_stash_pick,
which are proved and took most of the bounded run time.

9.1 Jobs
--------

The jobs are listed below with the last result and run time of each, from
single runs of their make targets on a machine shared with other
simulations. ``make formal`` runs the first fifteen and is part of CI.
``make formal-reach`` runs the three reach jobs and ``make formal-long``
runs alloc_count and alloc_race, and ``make regress`` runs both. alloc_race
was stopped at depth 32 in an earlier release, with no failure to frame 20
after 20 minutes. It is now bounded at depth 20, which it passed in 75 s,
and a run to depth 26 had reached frame 21 when it was stopped. A job
fails on a time-out, an undecided proof, an unreached cover or a crash. A
reach job states a cover as an assertion for the bounded engine and passes
only when that assertion fails, because the cover engine does not reach
such depths in reasonable time.

====================== ============================ ================= ======= =====================
Job                    Environment                  Engine            Depth   Last result
====================== ============================ ================= ======= =====================
order                  window                       abc bmc3          10      pass, 78 s
order_prove            window                       abc pdr           300 s   pass, 34 s
order_kind             window                       smtbmc bitwuzla   2       pass, 30 s
order_cover            window                       smtbmc yices      16      pass, 21 s
alloc                  allocator, no fence notices  abc bmc3          16      pass, 142 s
alloc_fence            allocator with fence notices abc bmc3          12      pass, 120 s
alloc_resident         allocator, no sweep reads or abc bmc3          21      pass, 210 s
                       STOPs
alloc_prove            allocator with fence notices abc pdr           300 s   pass, 93 s
alloc_stash            allocator, no fence notices  smtbmc bitwuzla   2       pass, 64 s
alloc_stash_fence      allocator with fence notices smtbmc bitwuzla   2       pass, 59 s
alloc_stash_order      allocator with fence notices smtbmc bitwuzla   2       pass, 141 s
alloc_stash_head       allocator with fence notices smtbmc bitwuzla   2       pass, 78 s
alloc_stash_slots      allocator with fence notices smtbmc bitwuzla   2       pass, 122 s
alloc_progress         allocator with fence notices smtbmc bitwuzla   2       pass, 19 s
                       at the leaf cache's rules
lcache_rate            leaf cache, inputs free      abc pdr           300 s   pass, 15 s
alloc_reach_heap       allocator, no fence notices, abc bmc3          40      pass, reached at step
                       sweep reads or STOPs                                   34 in 18 min 28 s
alloc_reach_stash      allocator, no fence notices, abc bmc3          40      pass, reached at step
                       sweep reads or STOPs                                   30 in 6 min 6 s
alloc_reach_fence_take allocator with fence notices abc bmc3          30      pass, reached at step
                                                                              17 in 46 s
alloc_count            allocator with fence notices smtbmc bitwuzla   2       pass, 190 s
alloc_race             allocator with early clears, abc bmc3          20      pass, 75 s
                       no sweep reads or STOPs
====================== ============================ ================= ======= =====================

The proof jobs order_kind, alloc_stash, alloc_stash_fence,
alloc_stash_order, alloc_stash_head, alloc_stash_slots, alloc_progress and
alloc_count run k-induction at depth 2, which means that every property and
invariant of the job holding in one cycle implies that all hold in the next.
The last five map the count RAM to registers before the solver runs
(section 9.3). They also assume what other jobs prove, as listed below, and
no job assumes what it proves itself, directly or through another job.

================= ======================================= ===============================
Job               Assumes                                 Proved by
================= ======================================= ===============================
alloc_stash_order the invariants of alloc_stash_fence     alloc_stash_fence
alloc_stash_head  the same, and a_stash_order             alloc_stash_fence,
                                                          alloc_stash_order
alloc_stash_slots the same, a_stash_pick,                 alloc_stash_fence,
                  a_stash_residency and                   alloc_stash_order,
                  a_stash_not_fenced                      alloc_stash_head, alloc_prove
alloc_count       a_take_reserved and a_reserved_kept     alloc_stash_slots
alloc_progress    a_change_room, a_tree_init,             alloc_count,
                  a_tree_row, a_tree_queue, a_tree_root,  alloc_stash_slots,
                  a_stage_slots, a_stash_room, a_descent  alloc_stash_fence
                  and a_enable_seen
================= ======================================= ===============================

The times of the CI jobs are from one run of ``make -j3 formal``, which
passed all of them in 437 seconds of wall time on the shared machine,
before alloc_stash_order joined them. alloc_resident was then run again
alone, without a_stash_order and a_stash_pick, and alloc_stash_order by its
own target, and their times are from those runs. The other bounded jobs
were not run again after that change. CI runs the jobs in parallel on 8
cores, which was not timed, and the longest job (alloc_resident) sets that
time. The time of alloc_count is from a run of its own target, and an
earlier run of the same proof by hand took 367 seconds. The results of the
reach and early-clear jobs come from runs of their scripts by hand, stopped
after the time given.

alloc_progress and lcache_rate were timed by their own targets. The
harness of the allocator gained the ports and the environment of the
progress job, which the other jobs do not enable, and of those only
alloc_stash and alloc_prove were run again on it (pass, 31 s and 29 s).

The early-clear job looks for R32. By the path below, its shortest trace
needs about 28 cycles, so the job was raised to depth 32, with sweep reads
and STOPs off, after a run at depth 24 with them found nothing to frame 21
in 25 minutes: the four handover credits, a first harvest of a block that
leaves a slot of it in the stash, the early clear, a second harvest of the
same block taken after it, that result handing out the slot again, and a
START taking one of the two copies. With the merged R32 fix the leaf model
no longer lets a harvest of the block be open at the early clear, because
the window executes older harvests of the block ahead of the clear. A
harvest taken once the clear has left the window may still run before the
allocator's fence notice, so the job keeps that case. Its last run, with
that assumption, found no failure of a_stash_not_armed up to frame 20
and was stopped after 20 minutes. It has therefore not shown whether
the allocator lets a slot be in the stash while it is ARMED.

9.2 Properties
--------------

Every proof property is also a concurrent assertion in the unit's bound
checker (``rtl/utm_order_checker.sv``, ``rtl/utm_alloc_checker.sv`` and
``rtl/utm_lcache_checker.sv``), which is on in the unit benches and the
top-level tests. Where a proof reads its environment model, the checker
keeps the same reference, built from the unit's ports. The window's checker records the response slot of each command
entry and whether its completion is still owed. The allocator's checker keeps
the RESERVED slots of every block (set by harvest results, cleared by a
START's take and by the fence clear of the block), the free count outside
fenced blocks from count deltas and fence notices, and a count of idle
cycles.

The properties, their assertions in the checkers and their results are
listed below. A depth is that of the bounded jobs named in section 9.1, and
a proof names its job.

====================== ================================ ============================ =====================
Property               Statement                        Checker assertion            Result
====================== ================================ ============================ =====================
a_block_order          an entry issues behind an older  a_block_order                proved, order_kind
                       entry of its block only while
                       that one is in flight and not
                       answered PARKED or RETRY
a_retry_alone          a retried entry issues with no   a_retry_alone                proved, order_kind
                       entry of its block in flight
a_open_once            no second handshake of an entry  a_open_once                  proved, order_kind
                       open in the leaf cache
a_one_issue            at most one issue a cycle        a_one_issue                  proved, order_prove
a_pick_any             the pick is one-hot, and         a_pick_any                   proved, order_kind
                       nonempty whenever an entry is
                       ready
a_op_stable            a stalled leaf operation holds   a_op_stable                  proved, order_prove
a_take_valid           the stash is taken only when     a_take_valid                 proved, order_prove
                       offered
a_cpl_once             a completion only for an open    a_cpl_once                   proved, order_kind
                       response slot
a_not_lost             a command entry leaves only      a_not_lost                   proved, order_kind
                       after its completion, or merged
a_cpl_progress         a pending completion leaves      a_cpl_progress               proved, order_kind
                       within twice the entries
a_retire_once          a gate entry is retired once     a_retire_once                proved, order_kind
a_marker_once          a gate marker is returned once   a_marker_once                proved, order_kind
a_expire_held          EXPIREs only in their own        a_expire_held_only,          proved, order_prove
                       entries, which hold nothing else a_expire_entry_kind
a_expire_ready         the root is refused only with    a_expire_ready               proved, order_prove
                       every EXPIRE entry taken
a_fence_held           the held fence entry holds only  a_fence_entry_kind           proved, order_prove
                       FENCE_CLEAR
a_fence_only_held      FENCE_CLEAR only in its held     a_fence_held_only            proved, order_prove
                       entry
a_sweep_shared         sweep operations only in shared  a_sweep_shared               proved, order_prove
                       entries
a_sweep_max            at most WIN_SWEEP sweep entries, a_sweep_max, a_sweep_count   proved, order_kind
                       matching the sweep count
a_sweep_done_once      sweep done only for an open      a_sweep_done_once            proved, order_kind
                       sweep operation
a_harvest_behind_clear no HARVEST of a block is taken   a_harvest_behind_clear       proved, order_prove,
                       while a FENCE_CLEAR of that                                   order_kind
                       block is in the window
a_stash_unique         no slot twice in the stash       a_stash_unique               proved,
                                                                                     alloc_stash_slots
a_stash_not_armed      no slot of the stash or its      a_stash_reserved             proved,
                       notice stage is ARMED                                         alloc_stash_slots;
                                                                                     depth 20 with early
                                                                                     clears
a_stash_reserved       every slot in the stash is       a_stash_reserved             proved,
                       RESERVED in the leaf                                          alloc_stash_slots
a_counts               free counts exact at the last    a_counts_exact,              proved, alloc_count
                       level and in range at all        a_count_range
a_root                 idle tree: root count equals the a_root_raw                   proved, alloc_count
                       free slots outside fenced blocks
a_stash_not_fenced     no stash slot of a fenced block  a_stash_not_fenced           proved, alloc_prove
a_sweep_answer         a sweep read is answered two     a_sweep_rd_answer            proved, alloc_prove
                       cycles later
a_full                 FULL only with no free slot      a_full                       proved, alloc_count
                       outside fenced blocks and an
                       empty stash
a_stash_room           the stash and its notice stage   a_stash_bound                proved, alloc_stash
                       never overflow                                                and alloc_stash_fence
a_reserved_kept        every RESERVED slot of an        a_reserved_kept              proved,
                       unfenced block is in the stash                                alloc_stash_slots
                       or its notice stage
a_stash_residency      residency of each stash slot     a_stash_residency            proved, alloc_prove
                       follows the line notices
a_stash_resident_first a resident slot is offered ahead a_stash_resident_first       proved,
                       of an evicted one                                             alloc_stash_slots
a_stash_offer          the offer follows the live       a_stash_offer                proved,
                       entries                                                       alloc_stash_slots
a_progress             a harvest is asked for within    a_progress                   proved, alloc_progress,
                       2 x LEVELS + 4 idle cycles                                    on the line rule of
                                                                                     section 9
a_quiet_before_enable  no harvest before ENABLE         a_quiet_before_enable        proved, alloc_prove
a_notice_single        the leaf cache sends no count    a_notice_single              proved, lcache_rate
                       and fence notice in one cycle
a_notice_rate          nor any of the two in the cycle  a_notice_rate                proved, lcache_rate
                       after one
====================== ================================ ============================ =====================

All 37 properties are proved. a_progress is proved on the condition that
line notices show the counts of the leaf (section 9), and was bounded at
depths 16, 12 and 21 before that in the leaf model without the rules of
the progress job. a_stash_not_armed is proved without early clears, and is
bounded at depth 20 with them. Every allocator proof but alloc_stash runs
with fence notices, under the leaf model's order around a fence clear given in
section 9. The harness judges the block order by a matrix of which entry
joined its block's order first, where it used 8-bit sequence numbers
before, because numbers of any width wrap in an unbounded proof while an
entry waits. The checker's a_full also requires that no
RESERVED slot lies outside a fenced block, which it counts from the same
reference as a_stash_reserved. The checker's a_stash_reserved implies
a_stash_not_armed, which is kept apart in the proofs because it is the
statement that the early-clear job checks.

The checker assertions a_cpl_mask, a_cpl_reach, a_change_pointers and
a_change_queue were added for the invariants of section 9.3. With them,
test-order_d4_l2, test-alloc_d4_l2 and test-alloc_d8_l3 were run at seed 1
and passed (30, 23 and 23 tests). test-order_random_d4_l2 was not run
again, and the four were not tried against planted faults. Before that,
with a_req_fenced added to the allocator's checker, test-alloc_d4_l2,
test-order_d4_l2 and test-order_random_d4_l2 were run at seed 1 and passed
(23, 28 and 10 tests). The window checker first failed to compile in the
simulator, because the merge of the R32 fix had declared its entry_q port
twice. The duplicate was removed.

9.3 Invariants
--------------

The invariants below were added for k-induction. Those with a checker
assertion are also asserted in the unit benches. The others relate the unit
to the harness's environment model (operations open in the leaf model,
open harvests and credits of the leaf model, response slots owed), which
the checkers keep in other forms or not at all.

=============== ============================================ ================== ==================
Invariant       Statement                                    Checker assertion  Result
=============== ============================================ ================== ==================
a_age_order     the window's age matrix is a strict total    a_age_order        proved, order_kind
                order (the counts of older entries are all
                distinct)
a_free_list     the first and last free shared entries are   a_free_list        proved, order_kind
                one-hot, not valid, ordered, and agree with
                their index and flags
a_flight        operations open in the leaf model are the                       proved, order_kind
                distinct entries of its queue, each ISSUED
a_issue_buffer  the issue buffer holds distinct ISSUED                          proved, order_kind
                entries not open in the leaf, its head and
                pointers agree, and every ISSUED entry is
                buffered or open
a_wait_queue    the waiting-START queue holds exactly the    a_wait_queue       proved, order_kind
                WAIT entries, each a START, its head vector
                and pointers agree
a_merge_tail    at most one tail entry a block               a_merge_tail       proved, order_kind
a_merge_stage   the merge stage holds one candidate and a    a_merge_stage      proved, order_kind
                fresh RESTART that is not yet merged
a_pend_kind     completions pend only on command entries,    a_pend_kind        proved, order_kind
                on a STOP or RESTART only once DONE, and a
                merge completion only on a merged RESTART
a_owed          every owed response slot is open and owed                       proved, order_kind
                once, by an entry, a merged RESTART or the
                completion leaving now
a_sweep_open    open sweep operations are the sweep entries                     proved, order_kind
                short of DONE plus the leaving notice
a_gate_held     a START or RESTART short of DONE holds its   a_gate_held        proved, order_kind
                open gate entry alone, and every operation
                buffered or open carries its entry's gate
a_block_state   the age and match matrices agree with the    a_block_state      proved, order_kind
                harness's entry order and the blocks, for
                every pair of entries waiting or in flight
a_cpl_mask      the completion pick mask covers the entries  a_cpl_mask         proved, order_kind
                at or after the pointer, or none
a_cpl_reach     a pending completion's age, plus twice its   a_cpl_reach        proved, order_kind
                distance from the pick pointer, plus one
                while the entry at the pointer owes a merge
                completion, is at most 2 x ENTRIES - 1
a_stash_count   the stash count equals the live entries      a_stash_count      proved, alloc_stash,
                                                                                alloc_stash_fence
a_stash_targets push targets are free, ranked 0 to n - 1,    a_stash_targets    proved, alloc_stash,
                and at least as many as the staged slots                        alloc_stash_fence
a_harvest_room  held and staged slots, credits and four      a_harvest_room     proved, alloc_stash,
                slots for every harvest requested, in                           alloc_stash_fence
                descent or in flight fit the stash
a_credits       credits out equal the model's credits plus   a_credit_bound     proved, alloc_stash,
                a credit request, at most HANDOVER_MAX                          alloc_stash_fence
a_asked         the model's open harvests of each open                          proved, alloc_stash,
                block equal the flights of that block, and                      alloc_stash_fence
                of a fenced block exceed them by at most
                five (four while its fenced request
                waits)
a_req_fenced    a waiting request marked fenced is of a      a_req_fenced       proved,
                fenced block                                                    alloc_stash_fence
a_descent       request and descent exclusive, the read flag a_descent          proved, alloc_stash,
                follows the wait flag, the level in range                       alloc_stash_fence
a_enable_seen   the unit's and the harness's ENABLE flags                       proved, alloc_stash,
                agree, and nothing is requested before it                       alloc_stash_fence
a_no_fence      no fenced block and no fenced request                           proved, alloc_stash
                without fence notices
a_change_room   the change queue holds at most 16 changes,   a_change_pointers  proved, alloc_count
                and its tail is its head plus its count
a_tree_init     before the initialization walk ends, every                      proved, alloc_count
                slot is FREE, no block is fenced and the
                tree is idle and full
a_tree_row      a count write reads the row as stored, and                      proved, alloc_count
                its change is one that the leaf cache can
                send and leaves the count in range
a_tree_queue    each block's stored count, or the count      a_change_queue     proved, alloc_count
                being written, followed by the block's
                queued changes, stays in range and ends at
                the leaf model's count (FENCED when fenced)
a_tree_root     the root plus the change passed up equals                       proved, alloc_count
                the sum of the stored counts of open blocks
a_take_reserved a START takes only a RESERVED slot of an                        proved,
                open block                                                      alloc_stash_slots
a_sweep_read    the unit's sweep read flag follows the                          depths 16, 12, 21
                harness
a_stash_age     the age rows order the live entries strictly a_stash_age        depths 16, 12, 21
                and totally, by distinct ranks
a_stash_head    the registered head is the oldest resident   a_stash_head       depths 16, 12, 21
                live entry
a_stash_order   the age rows are antisymmetric and           a_stash_age        proved,
                transitive on the live entries                                  alloc_stash_order
a_stash_pick    the head is one-hot, a candidate (resident   a_stash_head       proved,
                if any live entry is), and older than every                     alloc_stash_head
                other candidate, or empty with no candidate
a_stage_slots   staged slots are distinct, of the staged     a_stage_slots      proved,
                block, which is open, not in the stash,                         alloc_stash_slots
                RESERVED and of the staged residency
a_change_single the change queue holds one change in the                        proved,
                cycle after a count or fence notice and none                    alloc_progress
                otherwise
a_idle_tree     after 1, 2 and 3 idle cycles no change is                       proved,
                queued, being written or being added to the                     alloc_progress
                root
a_probe_row     a descent's read returns the row as stored                      proved,
                                                                                alloc_progress
a_line_target   a line descent started in the current run of                    proved,
                idle cycles reads an open block with FREE                       alloc_progress
                entries
a_idle_descent  the idle count is at most 4 with no descent                     proved,
                and no request, 2 (3 in its read cycle)                         alloc_progress
                while a descent started before the run is
                under way, and 6 (7 in its read cycle) for
                one started in it, with the sweep's turn
                spent at 2 and at 6
=============== ============================================ ================== ==================

a_stash_order and a_stash_pick state a_stash_age and a_stash_head in pairs
of entries. bitwuzla closed the pairwise form with the count RAM mapped to
registers, one invariant a job. Before that, yices left the pairwise form
with every stash property undecided in 10 minutes, as did abc pdr, and
the rank form was stopped after 2 minutes of yices. The rank form was not
run with bitwuzla. The checker keeps the rank form, which implies the
pairwise one. The first run of alloc_stash_slots failed on a notice stage
that held slots of a fenced block when the block's unfence notice freed
them, a state that cannot be reached because a result of a fenced block
brings no slots. a_stage_slots was then made to require an open block.

The induction steps of the count tree failed in turn on a change queue
whose tail was not its head plus its count, on a START taking a FREE slot
(so alloc_count assumes a_take_reserved), on a queued change that the leaf
cache cannot send, and on a count that a queued decrement took below zero.
Each is excluded by a_change_room, a_take_reserved, a_tree_row and
a_tree_queue. a_tree_queue follows each
queued change with the count that the leaf model held when the change
arrived, which the harness records in a shadow of the queue, so that every
step of the sum is checked against a register rather than against the
steps before it. The first statement, without that shadow and with the
count RAM taken as an array, was left undecided by yices, bitwuzla and abc
pdr in 10 minutes each. With both changes bitwuzla closed it, while yices
had not after 5 minutes and was stopped, so which change was needed was
not found out.

The progress invariants hold only under the leaf cache's rules of section
9, which the allocator's benches do not keep (their notices may meet in
one cycle), so the checker has none of them. They are written for
LEVELS = 2, where every descent is one read of the last level. A run of
idle cycles has no count or fence notice, so the counts of the leaf do not
change during it. The last level matches them from the third cycle of the
run and the root from the fourth. A descent started before the run may
still read a block that a notice of the cycle before the run emptied or
fenced. It waits one cycle for that change and one for a sweep read, is
refused in the fourth cycle, and the next descent waits one cycle for a
sweep read and asks for its harvest four cycles after its start, so the
bound of 2 x LEVELS + 4 = 8 idle cycles is met exactly. A bounded run of
the progress job with the bound cut to 7 failed at step 24 on that case,
so the bound is reached under the rules of the job. The same bounded run
with the sweep's turn removed from the allocator failed a_progress at step
20.

Before the line rule was added, a bounded run with fence notices at the
leaf cache's rate failed a_progress at step 20 with 9 idle cycles. Line
notices were then free in the leaf model, which showed two lines resident
with FREE entries while the tree held their blocks fenced or empty. Each was
refused in turn before a descent of the tree found a block. The leaf cache
never sends such notices, and with the line rule a bounded run of the job
passed to depth 30 before the invariants were written. Without the rate
rule the leaf model may leave up to 16 changes queued when a run of idle
cycles begins, and the descent waits for all of them.

With fence notices a_asked holds only as an inequality on a fenced block,
because the allocator stops counting a harvest as in flight at the fence
notice of its block, and a request that fires while marked fenced is not
counted at all. The leaf model answers such a harvest with no slots while
the block is fenced and has answered all of them by the unfence notice, so
the stash room follows from a_harvest_room. Without a_req_fenced, and with
a 3-bit count of open harvests that wrapped, the induction step failed on
a_asked.

9.4 Covers
----------

The cases below were shown reached, each at the depth of its trace.

==================================== ================= ====================== =====
Case                                 Cover             Job                    Depth
==================================== ================= ====================== =====
window full, a command refused       c_window_full     order_cover            4
EXPIRE entries full, the root        c_expire_full     order_cover            4
refused
a ready entry not issued             c_pick_two_ready  order_cover            5
retried entry issued after RES_RETRY c_retry_issue     order_cover            6
fence notice meeting a take of its   r_fence_take      alloc_reach_fence_take 17
block
full stash                           r_stash_full      alloc_reach_stash      30
full heap, every slot ARMED          r_heap_full       alloc_reach_heap       34
==================================== ================= ====================== =====

The full heap and the full stash lie deep, and their jobs run without sweep
reads and STOPs to be reached in reasonable time. A full heap needs every
slot ARMED by a START, so at least 16 takes behind four harvests, and a
first harvest result needs about 16 cycles, because the allocator takes its
four handover credits first. The stash room keeps one slot for each credit
out, so a full stash also needs the credits returned. Earlier runs stopped
after 12 minutes at frames 33 and 29 without a trace.

9.5 Properties left bounded
---------------------------

The property below could not be closed, with its strongest bound and the
reason.

- a_stash_not_armed with early clears (depth 20). An early clear frees
  RESERVED slots that the stash may still hold, so a_stash_reserved, on
  which the proof of alloc_stash_slots rests, does not hold in that
  environment. No induction was run for it.

a_full is proved by k-induction (alloc_count), that is from every state that
satisfies the proved invariants, and those include states with no FREE
slot. A full heap is reached from reset at step 34 (section 9.4). The
window's a_cpl_progress is proved with a_cpl_mask and a_cpl_reach, because
every cycle with a completion pending moves the pick pointer past one entry
or clears the merge completion of the entry at the pointer.

a_progress was bounded at depths 16, 12 and 21 until the progress job
proved it (section 9.3). It rests on the leaf cache's notice rate, which
lcache_rate proves, and on the line rule of section 9, which no job proves.

9.6 Checker assertions seen to fire
-----------------------------------

Each assertion added to the checkers for a proof property or for a rule of
a proof's environment was seen to fire in a unit bench on a copy of the RTL
with one planted fault. The faults are listed below. None of them is part
of the mutant table. The invariant assertions of section 9.3 were not tried
against planted faults.

=================== ================== =================================================
Assertion           Bench              Fault in the copy
=================== ================== =================================================
a_not_lost          test-order_d4_l2   a STOP or RESTART answered DONE owes no completion
a_stash_reserved    test-alloc_d4_l2   a taken stash entry stays live
a_stash_offer       test-alloc_d4_l2   the stash is offered only when entry 0 is live
a_full              test-alloc_d4_l2   FULL ignores the root count
a_progress          test-alloc_d4_l2   a descent starts only when the root count is zero
a_notice_single     test-lcache_d8_c4  an executed FENCE_CLEAR also sends a count notice
a_notice_rate       test-lcache_d8_c4  a count notice stays valid in the cycle after s3
                                       has no item
a_count_line        test-lcache_d8_c4  no line notice with a count change
a_count_shown       test-lcache_d8_c4  an EXPIRE's count notice carries 1, not the
                                       entries it freed
a_fence_no_line     test-lcache_d8_c4  a fence notice names its item's victim block
                                       instead of its own
=================== ================== =================================================

With each leaf cache fault the bench failed on the assertion named, and on
no other assertion but a_count_shown with the fault of a_count_line. The
fault of a_notice_rate was also given to lcache_rate. Its proof engine
reached no verdict in 300 s, because the first count notice lies behind a
fill, and a bounded run of the same harness failed a_notice_rate at step
13.

10 Suites
=========

10.1 Continuous integration
---------------------------

``make ci`` runs every case once. The unit benches of the coverage list and
the d4l2 cases of section 7.1 run on Verilator with coverage, and every
other case of every target runs on the simulator, with the assertions of the
bound checkers and the unique and priority case checks on. ``make test``
runs the simulator's share alone and ``make coverage`` the Verilator share,
followed by the cover points of both. The suites are defined in
``dv/suites.mk`` and ``dv/coverage/coverage.mk``.

Two top-level runs are left to ``make regress``, because they cannot fit the
CI's time:

=================================== ========================== ==========================================
Case                                Target                     Reason
=================================== ========================== ==========================================
Timeliness, seeds 1 to 3            test-top-measure-          over 4,000 events at half load, about 9
                                    timeliness                 minutes a seed alone
RandomBackpressure at seed 13       test-top-measure-          a case whose seed the target fixes,
                                    backpressure-13            failing until the next-group prefetch;
                                                               the case runs in CI at seed 1
=================================== ========================== ==========================================

The unit benches run at every geometry of their tests.mk files in CI,
those of the coverage list on Verilator and the others on the simulator.
Every cover-point bin of section 7.2 was hit by the CI's own runs in the
last full run, so no bin depends on a regress case.

10.2 CI sizes
-------------

The cases below take a shorter size in CI than in ``make regress``, which
sets ``UTM_FULL=1``. The full size is the one every earlier release ran in
CI. A CI size keeps every check of its case and was chosen so that each
cover-point bin that the full size hits is still hit by the CI size alone.

=================== ============================= ============================== =========================
Case                Target (test-...)             CI size                        Full size adds
=================== ============================= ============================== =========================
FenceClearRace      top-measure-fence-race-a, -b  rounds at +6, 0 and -6 cycles  rounds at +1, +3, +2, +4
                                                  (a) and +8 and -6 (b), heap    and -2, heap filled at
                                                  filled on a 4-cycle memory     200 cycles
ClearHarvestStart   top-measure-fence-harvest     rounds at -1, 0 and +3 cycles  rounds at +1 and +2, fill
                                                  from the error response,       at 200 cycles
                                                  4-cycle fill
StartInFencedBlock, top-measure-fences,           heap filled and refilled on    fills at 200 cycles
StartBehindClear,   -fences-behind,               a 4-cycle memory, the rest
LostStartWriteError -fence-lost-write             unchanged
StopRetryAtExpiry   top-measure-models            STOP at -8, -1, +8 and +16     every cycle from -8 to +8
                                                  cycles from the tick           and every 16 cycles to +96
RestartAtMissedPop  top-measure-models            RESTART at -4, -1, +4 and +16  every cycle from -4 to +4
                                                  cycles from the tick           and every 16 cycles to +96
ZeroDurationAtTick  top-measure-models,           the sweep at PRESCALE 1 and 2  the root's deadline 3,000
                    top-d4l2-models               with the root's deadline       cycles ahead
                                                  1,000 cycles ahead
PrefetchMovedOut    top-measure-expiry            64 RESTARTs over four blocks,  160 RESTARTs, timers
                                                  timers moved 6 ticks out       moved 20 ticks out
=================== ============================= ============================== =========================

The cases of the next-group prefetch (section 5.5) were written with both
sizes, which are listed below.

============================= ============================== =============================== ===========================
Case                          Target (test-...)              CI size                         Full size
============================= ============================== =============================== ===========================
HeldTick                      top-measure-held               200 long timers beside the      1,024 long timers
                                                             group
GroupEventBackpressure        top-measure-held               10 blocks of T among 320 long   12 blocks among 1,024
                                                             timers                          long timers
PrefetchBehindFailedWriteback top-measure-prefetch-fence     48 long timers                  128 long timers
RandomNextGroups              top-<build>-prefetch-random    96 long timers, 300 commands    256 long timers, 2,000
                                                                                             commands
============================= ============================== =============================== ===========================

Each changed case was run alone at seed 1 at both sizes. The CI sizes took
22% to 51% of the cycles of the full sizes, and each hit the same
cover-point bins. The fence races keep a clear judged before the fence and
one judged after it in each target: at -6 the clear is judged before the
fence, at 0 after it with the STARTs ending LOST, at +6 with a mix of OK and
FULL, and at +8 every START is answered FULL. The protocol-model cases keep
an offset before, at and after the tick, each answered OK, and the first
one answered STALE. What remains of the fence cases is mostly the account
checks, which read the registers of all 64 owners about three times a round.

StartIntoParkedExpire, HotBlocks, HotFillErrors, HotReset and
GenerationWrap keep their full size in CI, and the performance cases have
one size (section 4). A fill on the fast memory lost
StartIntoParkedExpire's only event of an owner above 7 in its target. Fewer
commands in the hot cases lost root-match corner bins that CI hits only one
to five times, and their run time is mostly the wait for long timers to
expire, which a faster tick did not shorten on the measurement build.
GenerationWrap needs 4,096 rounds for its generation to wrap.

10.3 Regression
---------------

``make regress`` runs, on the simulator unless stated:

* every case of every target at full size at seed 1 (``UTM_FULL=1``),
  including the two cases of section 10.1;
* the random targets again at seeds 2 and 3: RandomTraffic and
  RandomBackpressure, RandomShortTimers on every build, the d4l2 random
  cases, HotBlocks, HotFillErrors and HotReset on three builds, Timeliness,
  and the leaf cache, level and window random benches;
* ``make formal-long`` (alloc_count, and alloc_race bounded at depth 20) and
  ``make formal-reach``;
* the gate-level tests of the synthesized d4l2 netlist,
  ``test-gates-statuses`` and ``test-gates-reset``.

Each seed runs in a build folder of its own under ``build/regress``, and
``build/regress/regress.log`` holds every verdict. The last run is given
below.

The last run was made on commit b4cbd68, the RTL of the CI changes before
the next-group prefetch, on six cores beside other work. Of its checks, 195
passed and none failed when this was written, and the known failures of
``dv/known_failures.txt`` were reported as KNOWN: ClearBehindFailedPrefetch
of the leaf cache's random bench on all four geometries at every seed, and
RandomBackpressure at seed 13, which the next-group prefetch later fixed.
The full-size Timeliness at seed 1 was still running. The random targets
passed at seeds 2 and 3, the window's random bench among them after its
full-window cases were made to wait for a refused command (before that,
its coverage check missed the full_harvest and full_expire bins at seeds 2
and 3). Timeliness gave 99.66% and 99.91% at seeds 2 and 3, as in release
1.1. ``make formal-long`` passed (alloc_count in 756 s, alloc_race at depth
20 in 239 s), ``make formal-reach`` reached the full heap at step 34 (2,977
s), the full stash at step 30 and the fence take at step 17, and
``test-gates-statuses`` and ``test-gates-reset`` passed on the synthesized
d4l2 netlist. ``make regress`` was not run on the RTL of the next-group
prefetch. On that RTL the targets of section 5.5, Timeliness at seeds 1
to 3 (section 4.5) and the performance targets at seeds 1 to 3 were run
alone.

10.4 Run times
--------------

Each CI run writes the time of every check to ``build/ci_times.txt`` and of
every target to ``build/ci_targets.txt``. A run on two cores
(``taskset -c 0,1``, JOBS=2) on a clean clone at commit 602aa12 (release
1.2), while the other six cores ran design work, passed its 262 checks in
3,618 s with 7,155 s of busy time. The coverage run took 3,573 s of that
span, and its builds of the window model (366 s) and of the d4l2
top-level model (249 s) and its run of the long coverage cases (768 s)
were the longest parts. The
longest simulator targets were test-top-d4l2-generation (158 s),
test-top-measure-flush (147 s) and test-top-measure-prefetch (140 s). At
commit 962a13b, with the machine otherwise idle, the same run passed its
270 checks in 3,950 s with 7,864 s of busy time. On eight cores at commit
40cbeb9 the 270 checks passed in 1,010 s with 7,758 s of busy time.
