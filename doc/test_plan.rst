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
deadline order, ties in slot order  ExpiryOrder            top-measure-directed, failing
                                                           top-d64l3
keys near 2^31, horizon             LongDurations          top-measure-directed  passing
ring filled to its quota, index     RingToQuota            top-measure-directed, passing
wrap modulo twice the size                                 top-p1o1
interrupt moderation by count and   Interrupts             top-measure-directed  passing
ticks, clear by CONS_INDEX
every port at once, faults, stale   RandomTraffic          top-measure-random,   failing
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
timers across the 32-bit tick wrap  none                   none                  not built
fill errors, fencing, fence clear,  none                   none                  not built
LOST events, ring write errors
owner flush and rebuild             none                   none                  not built
reserved window entries, fenced     none                   none                  not built
free counts and stash, merged gate
hand-over, flush drain
=================================== ====================== ===================== =========

ExpiryOrder passes at the measurement build and fails at D = 64, LEVELS = 3.
RandomTraffic passes at D = 4, LEVELS = 2 and with one port and one owner,
and fails at the measurement build. Every target with eight ports also ends
with the simulator's exit code 1, because the root checker's assertion that a
gate insert has an entry offered fails.

The tick wrap cannot be reached at the top level, because NOW is read-only
and starts at 0, so about 2^32 cycles would have to pass. LongDurations covers
keys near 2^31 instead. A merged RESTART is not forced: FailedInserts sends
adjacent RESTARTs of one handle, which the window may or may not merge, and
both outcomes are checked.

3 Performance
=============

The measurements run at the measurement build in ``test-top-measure-perf``
and print ``PERF`` lines, which the run also keeps in ``perf.txt``. A missed
target is reported as MISSED and does not fail the test. The burst is 1,024
deadlines in CI and 4,096 with ``UTM_BURST=4096``.

=================================== ====================== =========
Measure                             Test                   State
=================================== ====================== =========
command throughput, 90% hits        ThroughputHits         missed
command throughput, random handles  ThroughputMisses       met
start latency at 10% and 95% fill   StartLatency           met
burst of deadlines on one tick      ExpiryBurst            met
timeliness at half load             Timeliness             missed
=================================== ====================== =========
