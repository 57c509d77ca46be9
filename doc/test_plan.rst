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
Every test has a cycle watchdog. The model has its own self-tests, which feed
it a serial executor's traffic and faulty variants of it.

2 Tests
=======

The tests and the make targets that run them are listed below. State is one
of passing, failing, not run (the top level did not yet elaborate) or not
built.

=================================== ====================== ===================== =========
Feature or corner case              Test                   Target                State
=================================== ====================== ===================== =========
model checks can fail               model self-tests       test-top-model        passing
register reset values, access,      Registers              top-measure-directed  not run
unmapped addresses, field masks
QUOTA, RING_SIZE, ring register,    Registers,             top-measure-directed  not run
CONS_INDEX refusals                 RingRegisters
every status and the ingress        Statuses               top-measure-directed, not run
check order                                                top-d4l2, top-p1o1
ignored fields (START handle,       Statuses               top-measure-directed  not run
RESTART tag, reserved bits)
duration 0, disabled owner events   Statuses               top-measure-directed  not run
deadline order, ties in slot order  ExpiryOrder            top-measure-directed, not run
                                                           top-d64l3
keys near 2^31, horizon             LongDurations          top-measure-directed  not run
ring filled to its quota, index     RingToQuota            top-measure-directed, not run
wrap modulo twice the size                                 top-p1o1
interrupt moderation by count and   Interrupts             top-measure-directed  not run
ticks, clear by CONS_INDEX
every port at once, faults, stale   RandomTraffic          top-measure-random,   not run
and foreign handles                                        top-d4l2, top-p1o1
back-pressure on responses,         RandomBackpressure     top-measure-random    not run
commands and memory
stop or restart at the root match   StopAtExpiry           top-measure-races     not run
failing and merged inserts earlier  FailedInserts          top-measure-races,    not run
than the root                                              top-d4l2
stale handle after slot reuse       StaleAfterReuse        top-measure-races     not run
stop from a non-owner               Statuses, random tests top-measure-*         not run
restart raising a block minimum     RestartRaise           top-measure-races     not run
during a sibling fill
reset in mid-traffic, access in     ResetInTraffic         top-measure-races     not run
the first cycle after reset
100% occupancy with quota           FullOccupancy          top-d4l2              not run
exhausted, FULL
timers across the 32-bit tick wrap  none                   none                  not built
default geometry bring-up           Smoke                  top-default           not run
fill errors, fencing, fence clear,  none                   none                  not built
LOST events, ring write errors
owner flush and rebuild             none                   none                  not built
reserved window entries, fenced     none                   none                  not built
free counts and stash, merged gate
hand-over, flush drain
=================================== ====================== ===================== =========

The tick wrap cannot be reached at the top level, because NOW is read-only
and starts at 0, so about 2^32 cycles would have to pass. LongDurations covers
keys near 2^31 instead. A merged RESTART is not forced: FailedInserts sends
adjacent RESTARTs of one handle, which the window may or may not merge, and
both outcomes are checked.

3 Performance
=============

The measurements run at the measurement build in ``test-top-measure-perf``
and print ``PERF`` lines, which the run also keeps in ``perf.txt``. A missed
target is reported as MISSED and does not fail the test.

=================================== ====================== =========
Measure                             Test                   State
=================================== ====================== =========
command throughput, 90% hits        ThroughputHits         not run
command throughput, random handles  ThroughputMisses       not run
start latency at 10% and 95% fill   StartLatency           not run
burst of 4,096 deadlines            ExpiryBurst            not run
timeliness at half load             Timeliness             not run
=================================== ====================== =========
