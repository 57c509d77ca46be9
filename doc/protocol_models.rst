=====================================
Uglich-TMU Protocol Models
=====================================

1 Models
========

The protocol between the window (``utm_order``) and the leaf cache
(``utm_lcache``), and between the leaf cache and memory, is checked by two
Murphi models in ``model/``. ``make model`` translates each one with rumur,
compiles the verifier with ``-O2 -mcx16`` and runs it. The target fails when
rumur or the compiler is missing, when a verifier reports an error, and when a
run takes more than 300 s.

``utm_message.m`` describes the protocol as messages. Issued operations travel
to the leaf cache in issue order, and results and fill notices travel back in
one ordered channel. The leaf cache holds its tags, MSHRs, fill buffers and
writeback entry. Memory answers every outstanding read and write in any order,
with OKAY or with an error. A result that the window does not expect for the
entry it names, a replay that misses or reaches a line without pins, and a
fill notice whose count differs from the parked operations are errors.

``utm_pipeline.m`` describes the leaf cache cycle by cycle, with the window
around it. An operation passes a tag stage (verdict from tags, MSHRs, pins and
the retry shadow), a read stage (RAM read) and a write stage (RAM write and
result). The window sees a result in the cycle after the write stage and
issues at most one operation every other cycle, which is the architecture's
rate of one operation per two cycles. All tables are modelled: tags, in-flight
counts per way, pins, MSHRs and the writeback entry. Every decision of a cycle
reads the registers as they were at the clock edge.

2 Sizes
=======

Both models use the smallest size at which requests collide. Every operation
acts on the one slot of its block, so STOP, RESTART, START write, HARVEST and
EXPIRE meet on the same entry.

================================ ============= ==============
Item                             Message model Pipeline model
================================ ============= ==============
Blocks (one set)                 2             2
Ways                             1             1
MSHRs (held for EXPIRE)          2 (1)         2 (1)
Writeback entries                1             1
Window entries                   3             3
Operations per run               4             4
Prefetches per run               1             0
Memory errors per run            1             0
================================ ============= ==============

A set of two ways never needs a victim with two blocks, so the set has one way
and every install of one block evicts the other. A slot holds FREE, RESERVED
or ARMED and a one-bit deadline. START arms the slot at deadline 0, RESTART
moves the deadline to the other value, and EXPIRE pops deadline 0, so a
RESTART ahead of an EXPIRE changes its outcome. A START enters only when the
slot is RESERVED in window order, as the stash ensures, and at most one EXPIRE
is in the window.

3 Properties
============

The properties below are checked in every reachable state, or at the moment
named.

============ ==================================================================
Property     Statement
============ ==================================================================
Ownership    A block has at most one valid line, never a valid line and a
             writeback entry at once, and its owning copy (line, else
             writeback entry, else memory) equals the value of the executed
             operations. In the pipeline model a way never changes block
             under an operation that hit it.
Data         When an operation executes, the value it reads equals the value
             of a sequential execution in window order. A filled buffer holds
             that value too.
O1, O3       When an operation executes, every older operation of its block
             has executed. Replays are covered because they execute through
             the same check.
O4           No read of a block is outstanding or filled while a writeback of
             the block is outstanding.
O8           Every START write that arms a slot ends in exactly one successful
             STOP, one expiry or one LOST event, or is still armed.
Progress     From every reachable state a state is reachable in which every
             operation has completed and nothing is in flight (rumur
             liveness). A retry loop with no way out fails it.
============ ==================================================================

4 Results
=========

The runs below are those of ``make model`` on 8 threads. The liveness pass of
rumur runs on one thread and takes most of the message model's time, so a
machine with fewer cores comes closer to the 300 s limit.

============== ========= =========== ======== ======
Model          States    Rules fired Time (s) Result
============== ========= =========== ======== ======
utm_message    8,459,781 23,888,480  248      pass
utm_pipeline   144,245   350,565     13       pass
============== ========= =========== ======== ======

5 Decisions
===========

The protocol text leaves the points below open. The models take these
choices, and both pass with them.

1. Retry shadow. When the leaf cache answers RES_RETRY to an operation of a
   block, it answers RES_RETRY to every later operation of that block that is
   not a replay, until the window has seen the first RES_RETRY. In the
   pipeline this lasts 3 cycles after the tag-stage verdict (constant
   ``SHADOW``), which is the time from the verdict to the first issue that
   knows of it.
2. Replays pass the shadow and the pin check, and a replay decrements the pin
   of its line at its tag-stage verdict. The operation in the tag stage is
   counted in the way's in-flight count from that verdict.
3. An install counts the operation in the tag stage as in flight. It waits
   while the tag stage holds an operation of the filled block or of the
   victim's block.
4. An install takes the RAM ahead of new operations. While a filled block has
   a victim but the RAM or the tag stage is busy, the leaf cache holds
   ``lcache_order_op_ready`` low.
5. A fill notice is sent for every fill, also for a prefetch with nothing
   parked and for a fill that ends in a fence. It leaves after every result of
   an operation that reached the tag stage before the install. The leaf cache
   sends a notice only for a fill on which an operation parked (doc/units.rst
   section 4.1). A notice for a block with nothing parked changes nothing in
   the window, so the model's choice covers the leaf cache's.
6. A read error on a fill, or a write error on a writeback that a fill waits
   for, fences the block, releases the MSHR without an install and sends the
   fill notice. The replays then complete FENCED.
7. An operation of a fenced block completes FENCED at once, even ahead of an
   older operation of its block that is still parked. It reads and writes
   nothing, so its completion order is free. A START write that meets a
   fenced block ends as a LOST event.
8. A command opens an MSHR only while fewer than MSHRS minus the held count
   are open for commands. An EXPIRE or a prefetch may take any free MSHR.

6 Counterexamples
=================

Each case below was found with the decision named in it switched off. The
constants ``RETRY_SHADOW`` (message model), ``SHADOW``, ``INSTALL_INTERLOCK``
and ``INSTALL_PRIORITY`` (pipeline model) switch them.

6.1 Stop lost behind a retried START
------------------------------------

Found by the message model without decision 1.

Stimulus. HARVEST, START and STOP of one slot enter the window, and the block
is not resident. HARVEST and START are issued back to back. HARVEST misses,
opens an MSHR and parks. The fill is installed with one pin before START
reaches the tags. The window replays HARVEST and then issues STOP, because
START is still in flight and neither parked nor waiting for reissue.

Expected. The STOP runs after the START and frees the slot.

Seen. START reaches the pinned line and is answered RES_RETRY. The HARVEST
replay executes and releases the pin, and STOP then hits the unpinned line and
executes ahead of START. STOP finds a RESERVED slot and fails, and the retried
START arms a timer that software has stopped (O1 and data checks).

A second form was found by reasoning and is covered by the same decision. An
operation misses while no MSHR is free and is answered RES_RETRY. Before the
window sees that, an MSHR is freed (a fill error or an install of another
block), a younger operation of the same block opens an MSHR and parks, and
its replay executes ahead of the retried one.

6.2 Install under a hit in the tag stage
----------------------------------------

Found by the pipeline model without decision 3.

Stimulus. Block 1 is resident in the one way with no pins, and a fill of
block 0 waits in its MSHR. A HARVEST of block 1 is in the tag stage in the
cycle that the install of block 0 chooses its victim.

Expected. The HARVEST executes on block 1.

Seen. The HARVEST hits way 0 on the old tag, and the install sees an in-flight
count of zero because the HARVEST is counted only at the end of the cycle.
Block 0 replaces block 1, and the HARVEST reads and writes block 0 (ownership
check).

6.3 Fill starved by retries
---------------------------

Found by the pipeline model without decision 4.

Stimulus. A RESTART of block 0 parks on the only command MSHR and its fill
returns. RESTARTs of block 1 keep missing with no MSHR free.

Expected. Block 0 is installed, the RESTART replays and the MSHR is freed for
block 1.

Seen. The window reissues the retried RESTARTs every other cycle, so the read
and write stages are never empty together and the install never gets the RAM.
No operation completes again (progress check).

6.4 Fenced operation completes ahead of a parked one
----------------------------------------------------

Found by the message model, and resolved by decision 7.

Stimulus. RESTART and then EXPIRE of one block are issued back to back. The
RESTART misses and parks, and its fill returns SLVERR before the EXPIRE
reaches the tags.

Expected, by O1. The RESTART completes before the EXPIRE.

Seen. The block is fenced, the EXPIRE completes FENCED at once, and the
RESTART completes FENCED after its replay. Neither reads or writes the block,
so the order is accepted and the O1 check excludes fenced completions.

7 Test cases
============

The directed tests below follow from the counterexamples and decisions. The
leaf-cache testbench drives ``order_lcache_op`` and memory directly, and the
window testbench drives the leaf-cache interface from a model of it.

======= ========== ============================================================
Test    Testbench  Stimulus and check
======= ========== ============================================================
PM-1    lcache     Miss with HARVEST, then START and STOP of the same slot
                   issued back to back, with the fill answered as early as
                   memory allows. START must be answered RES_RETRY, STOP too,
                   and after the replays the order of effects must be HARVEST,
                   START, STOP (the slot ends FREE, STOP succeeds).
PM-2    lcache     All command MSHRs busy with other blocks. Issue A, then B
                   of one missing block, and complete one of the other fills
                   (OKAY, then again with SLVERR) between the two tag lookups.
                   B must be answered RES_RETRY, not RES_PARKED.
PM-3    order      From the leaf-cache model, answer RES_RETRY to A and then
                   RES_DONE to a younger B of the same block. The window must
                   flag the protocol error with an assertion. Also check that
                   after a RES_RETRY no younger operation of the block is issued
                   before A is reissued.
PM-4    lcache     One set full, a hit to the victim block in the tag stage in
                   the cycle that a fill becomes ready. The install must wait
                   one cycle, and the hit must read and write its own block.
PM-5    lcache     One command MSHR filled while operations of another missing
                   block are retried on every issue slot. The install must
                   happen within a few cycles (``lcache_order_op_ready`` low
                   until it does), and every operation must complete.
PM-6    lcache     Fill answered SLVERR with one parked operation and a younger
                   operation of the block in flight. Both complete FENCED, the
                   fill notice is sent, and the replay completes FENCED.
PM-7    lcache     Dirty eviction of block X with the write response held, then
                   a miss on X. No read of X may be issued before the write
                   response. Repeat with SLVERR on the write: X is fenced, its
                   armed entry leaves as one LOST event and the parked
                   operation completes FENCED.
PM-8    lcache     Prefetch of a block with no operation, then a miss on it
                   while the fill is outstanding. The operation parks on the
                   prefetch MSHR, the notice carries it, and its replay hits.
PM-9    order      STOP and EXPIRE of one armed slot in both window orders, each
                   with a miss. The STOP succeeds exactly when it is older, and
                   the START ends in exactly one event or one successful stop.
======= ========== ============================================================

8 Limits of the models
======================

The models leave out the points below.

* One slot per block, one set and one writeback entry. Several entries of a
  block, strobes and the block minimum are not modelled.
* HARVEST results to the allocator, update messages, gate and pop markers, the
  event buffer room check and the RESTART merge of O9.
* Protection of prefetched lines. With one way, protection would forbid every
  install. Note that a protected line whose EXPIRE never comes (its timer was
  stopped) is not released by any rule in the architecture.
* The pipeline model has no memory errors and no prefetch, and its window
  issues without back-pressure from ingress. The retry shadow is kept in it,
  but at this size it passes without it too, because decision 4 holds issue
  while a fill waits. The shadow is still needed where an MSHR is freed
  without an install (a fill error), which the message model covers.
* Fence clear, sweep, reset in mid-traffic and the window's two held entries.
