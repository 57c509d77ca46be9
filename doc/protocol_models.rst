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
one ordered channel. The window issues only the oldest operation of each
block, as the leaf-operation interface requires. The leaf cache holds its
tags, fence bits, MSHRs, fill buffers and writeback entry, and the allocator
keeps its free counts and stash from leaf results and fence notices. Memory
answers every outstanding read and write in any order, with OKAY or with an
error. A read error fences the block, and so does a write error, after which
software zeroes the block in memory. Software writes FENCE_CLEAR, which
enters the window in its held entry and runs in the order of its block. A
result that the window does not expect for the entry it names, a replay that
misses or reaches a line without pins, and a fill notice whose count differs
from the parked operations are errors.

``utm_pipeline.m`` describes the leaf cache cycle by cycle, with the window
around it. An operation passes a tag stage (verdict from tags, MSHRs, pins and
the retry records), a read stage (RAM read) and a write stage (RAM write and
result). The window keeps the issue rules of the leaf-operation interface, so
several operations of one block can be in the leaf cache at once. It loads its
issue register from its state before the cycle's result, as a registered pick
does, and the leaf cache takes the register in at most every other cycle and
may refuse any slot. All tables are modelled: tags, in-flight counts per way,
pins, MSHRs, the writeback entry and the retry records. Every decision of a
cycle reads the registers as they were at the clock edge. The pipeline model
has no memory errors. In ``make model`` the message model issues only the
oldest operation of each block (``ISSUE_OLDEST``). Its back-to-back form is
run by hand (section 4).

2 Sizes
=======

Both models use the smallest size at which requests collide. Every operation
acts on the one slot of its block, so STOP, RESTART, START write, HARVEST,
EXPIRE and fence clear meet on the same entry. The sizes are listed below.

================================ ============= ==============
Item                             Message model Pipeline model
================================ ============= ==============
Blocks (one set)                 2             2
Ways                             1             1
MSHRs (held for EXPIRE)          2 (1)         2 (1)
Writeback entries                1             1
Window entries                   3             3
Held window entry (fence clear)  1             0
Retry records                    0             3
Operations per run               4             4
Fence clears per run             1             0
Prefetches per run               1             0
Memory errors per run            1             0
Errors on a fence clear's refill 1             0
================================ ============= ==============

A set of two ways never needs a victim with two blocks, so the set has one way
and every install of one block evicts the other. A slot holds FREE, RESERVED
or ARMED and a one-bit deadline. START arms the slot at deadline 0, RESTART
moves the deadline to the other value, and EXPIRE pops deadline 0, so a
RESTART ahead of an EXPIRE changes its outcome. A HARVEST is entered for a
block with a free count and hands its slot to the stash when it finds it
FREE. A START enters only with a stash slot, and at most one EXPIRE is in the
window. The two blocks are a scalarset, so the verifier explores one of each
pair of mirrored states.

The one memory error can fall on any fill or writeback. The second error is
allowed only on the refill of a fenced block, which is the only read of a
fenced block, so that a fence clear whose read fails again is reached within
the time limit. A run with two errors anywhere passed too (section 4), but it
is not part of ``make model``.

3 Properties
============

The properties below are checked in every reachable state, or at the moment
named.

============ ==================================================================
Property     Statement
============ ==================================================================
Ownership    A block has at most one valid line, never a valid line and a
             writeback entry at once, and the owning copy (line, else
             writeback entry, else memory) of a block that is not fenced
             equals the value of the executed operations. In the pipeline
             model a way never changes block under an operation that hit it.
Data         When an operation executes, the value it reads equals the value
             of a sequential execution in window order. A filled buffer of a
             block that is not fenced holds that value too.
O1, O3       When an operation executes, every older operation of its block
             has executed. In the message model this also holds for
             operations that complete FENCED and for fence clears.
O4           No read of a block is outstanding or filled while a writeback of
             the block is outstanding, also after a write error.
O8           The STARTs answered OK equal the successful STOPs, expiries and
             LOST events plus the live timers (ARMED slots, and STARTs not yet
             written). A LOST event is delivered only for a live timer and
             from its own value, a START write finds its slot RESERVED, and
             software never zeroes a live timer.
O10          A stash slot is RESERVED in its block, and its block is not
             fenced.
Fence        No operation other than a fence clear reads or writes the data of
             a fenced block. A fenced block has no writeback entry, and a line
             or MSHR of it exists only while a fence clear of it is in the
             window. A frozen timer of a block fenced by a read error stays
             intact in memory.
Parking      A parked operation has an open MSHR of its block or a fill
             notice of its block on the way.
Progress     From every reachable state a state is reachable in which every
             operation, fence clear included, has completed and nothing is in
             flight (rumur liveness). A retry loop with no way out fails it.
============ ==================================================================

4 Results
=========

The runs below were made with ``make model`` on 8 threads, while other jobs
kept the machine loaded. The liveness pass of rumur runs on one thread and
takes most of the message model's time.

================================= ========= =========== ======== ======
Model                             States    Rules fired Time (s) Result
================================= ========= =========== ======== ======
utm_message                       2,036,487 5,777,855   98       pass
utm_pipeline                      655,091   2,616,330   136      pass
utm_message, two memory errors    2,750,540 7,887,211   285      pass
utm_message, back-to-back issue   about     not read    385      safety
                                  13.26 M                        pass,
                                                                 liveness
                                                                 stopped
================================= ========= =========== ======== ======

The back-to-back row sets ``ISSUE_OLDEST`` false and ``RETRY_SHADOW`` and
``WAIT_BEHIND`` true, with ``CHANNEL`` at 7. The window then issues under the
rules of the leaf-operation interface, a RES_RETRY shadows the operations of
its block issued before the window saw it, and operations behind a parked one
wait (decision 17). Every safety property held in the states explored in
385 s (the per-thread counts summed to about 13.26 million), but the
liveness pass had 13 million constraints left after a further 5 minutes and
was stopped. Progress under back-to-back issue is therefore shown only by
the pipeline model, which has no memory errors or fence clears.

The last row changes ``MEM_ERRORS`` to 2 and is run by hand, because it comes
too close to the time limit. Cases 6.5 to 6.8 of section 6 were found by runs
of the safety properties alone, each with one switch of the model changed.

5 Decisions
===========

The protocol text leaves the points below open. The models take these
choices, and both pass with them. Points 1 to 8 were taken for the first
issue rule. Points 9 to 16 come with memory errors and fence clears, and
points 17 and 18 with back-to-back issue.

1. Retry records. When the leaf cache answers RES_RETRY to an operation of a
   block for a reason of its own, it keeps a record of the block and the
   window entry. The record answers RES_RETRY to every later operation of
   the block that is not a replay and not the retried operation itself. It
   ends after it has checked the first operation taken in a cycle after its
   RES_RETRY reached the window, because the window may have chosen that
   operation before it saw the retry. A retry given by a record leaves no
   record. Under the oldest-operation issue rule no later operation of the
   block can be in the leaf cache, so the message model leaves the records
   out (``RETRY_SHADOW``).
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
   sends a notice only for a fill on which an operation parked. A notice for
   a block with nothing parked changes nothing in the window, so the model's
   choice covers the leaf cache's.
6. A read error on a fill, or a write error on a writeback that a fill waits
   for, fences the block, releases the MSHR without an install and sends the
   fill notice. The waiting fill is never issued, so the stale copy in memory
   is never read. The replays then complete FENCED.
7. An operation of a fenced block completes FENCED at once and reads and
   writes nothing. A START write that meets a fenced block ends as a LOST
   event.
8. A command opens an MSHR only while fewer than MSHRS minus the held count
   are open for commands. An EXPIRE or a prefetch may take any free MSHR.
9. A fence clear acts only on a block that was fenced when the clear entered
   the window. The window records the block's fence state at entry, which is
   the moment the FENCE_CLEAR write is answered, and passes it with
   ``OP_FENCE_CLEAR``. A clear entered for a block that was not fenced then
   completes at once and touches nothing, even if the block has been fenced
   since. The interface says that a clear of a block that is not fenced
   changes nothing, without saying when that is judged. Case 6.5 shows why
   it must be judged at entry.
10. A fence clear takes an MSHR from the command pool, never a held one, so
    it cannot delay an EXPIRE. When no command MSHR is free it is answered
    RES_RETRY like a command.
11. A fence clear of a fenced block misses, parks and is replayed by the fill
    notice like any other operation. A replay that finds the block resident
    runs the clear. A replay that finds no line means that the refill failed,
    and the clear then completes with the block still fenced, no LOST event
    and no slot changed.
12. An EXPIRE of a fenced block completes with no event and returns its pop
    marker, and a HARVEST of a fenced block reserves nothing. The interface
    of the leaf operations lists STOP, RESTART, START, HARVEST, SWEEP and
    REBUILD for fenced blocks, but not EXPIRE.
13. The allocator drops the stash slots and the free count of a block in the
    same step as the fence (``lcache_alloc_fence``). In the design the drop
    must be complete before the error can be read in ERR_INFO, so that no
    START can take a slot of the block after software has seen the fence.
14. A write error on a writeback delivers the entry's ARMED timer as LOST at
    once. A RESERVED entry in the failed writeback is simply dropped with the
    stash, and a START that already holds it meets the fence and ends LOST.
15. Software zeroes a block fenced by a write error at any time after the
    error, and writes FENCE_CLEAR for it only after that. Zeroing also sets
    every generation of the block to 0, so handles of its lost timers can
    match later timers of the same slots sooner than the 12-bit generation
    would otherwise allow. The model has no generations and leaves this open.
16. Whether a block fenced by a read error can also suffer a write error is
    settled by the model. It cannot, because a fenced block is never
    resident and so is never written back.

17. Operations behind a parked operation of their block wait
    (``WAIT_BEHIND``). An operation that finds an open MSHR of its block or
    its line pinned for replays parks or retries, also when the block is
    fenced or when it is a fence clear with nothing to clear. A replay of a
    fenced block that finds the line of a fence clear's refill gives up its
    pin. Operations of a fenced block may still complete ahead of older ones
    whose MSHR a fill error has released, because all of them end with no
    effect. None passes a fence clear, unless the clear's own refill has
    failed.
18. In the back-to-back form, software writes FENCE_CLEAR only when no
    result of the block is on the way to the window. It learns of the fence
    from the error log, which takes far longer than the result path of a
    few cycles. Without this assumption the window could issue the clear
    before it sees that an older operation parked, which is case 6.6.

6 Counterexamples
=================

Each case below was found with the decision named in it switched off. The
constants ``RETRY_SHADOW``, ``ISSUE_OLDEST``, ``CLEAR_FENCE_AT_ENTRY``,
``ERROR_NOTICE`` and ``WB_ERROR_CANCELS_FILL`` (message model),
``INSTALL_INTERLOCK`` and ``INSTALL_PRIORITY`` (pipeline model) switch them.
Case 6.9 was found with the end of a retry record changed in the model's
text.
Cases 6.1 and 6.4 were found under the first issue rule, which let several
operations of a block into the leaf cache, and the oldest-operation rule
removes them as well.

6.1 Stop lost behind a retried START
------------------------------------

Found by the message model under the first issue rule, without decision 1.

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

Found by the message model under the first issue rule.

Stimulus. RESTART and then EXPIRE of one block are issued back to back. The
RESTART misses and parks, and its fill returns SLVERR before the EXPIRE
reaches the tags.

Expected, by O1. The RESTART completes before the EXPIRE.

Seen. The block is fenced, the EXPIRE completes FENCED at once, and the
RESTART completes FENCED after its replay. Neither reads or writes the block,
so this order was accepted then. Under the oldest-operation rule the EXPIRE is
not issued before the RESTART completes, and the model now checks O1 for
fenced completions too.

6.5 Fence clear written before the fence
----------------------------------------

Found by the message model without decision 9.

Stimulus. Block 1 is resident and dirty, and its slot is RESERVED by a
HARVEST that has executed. Software writes FENCE_CLEAR for block 1 while it
is not fenced, and a START then takes the reserved slot from the stash, so
the window holds the clear and then the START on block 1, neither of them
issued yet. A miss on block 0 evicts block 1, and the writeback of block 1 is
answered SLVERR, which fences block 1. Software zeroes block 1 in memory.

Expected. The START meets the fence, and its timer is delivered as one LOST
event. The block stays fenced until software clears it again.

Seen. The clear reaches block 1 after the fence, refills it, turns it FREE
and unfences it. The START then writes a slot that is FREE, not RESERVED. Its
response was OK, but no timer exists and no event or STOP can end it (O8
check). With that check removed, the model goes on to a state in which
software, zeroing the block as it must after the write error, wipes a timer
that was armed after the early clear. Where memory still held an ARMED copy
from an earlier writeback, the clear would deliver an ended timer as LOST a
second time. That form needs a second eviction of the block and is not
reached at this size.

6.6 Older replay on the fence clear's line
------------------------------------------

Found by the message model under the first issue rule (``ISSUE_OLDEST``
off).

Stimulus. An EXPIRE of block 0 misses and parks, and its fill is answered
SLVERR, which fences block 0. Software writes FENCE_CLEAR for block 0, and
the window issues it before it has seen the EXPIRE's RES_PARKED. The clear
opens an MSHR and parks, and its refill is answered OKAY and installed.

Expected. The EXPIRE completes with no effect on the fenced block, and then
the clear runs.

Seen. The EXPIRE's replay reaches the refilled line, which is pinned for the
clear, and executes on the data of the fenced block ahead of the clear (fence
check). Under the oldest-operation rule the clear is not issued while the
EXPIRE is in the leaf cache.

6.7 Parked operation forgotten after a fill error
-------------------------------------------------

Found by the message model without the notice of decision 6
(``ERROR_NOTICE`` off).

Stimulus. A HARVEST of a block that is not resident misses and parks, and its
fill is answered SLVERR.

Expected. The block is fenced, the fill notice is sent, and the HARVEST
replays and completes with no effect.

Seen. The MSHR is released with no notice, and the HARVEST stays parked with
no MSHR and no notice of its block on the way (parking check).

6.8 Fill issued after a failed writeback
----------------------------------------

Found by the message model without the cancel of decision 6
(``WB_ERROR_CANCELS_FILL`` off).

Stimulus. Block 1 is dirty and is evicted by the fill of block 0. A STOP of
block 1 misses and its fill waits for the writeback (O4). The writeback is
answered SLVERR.

Expected. Block 1 is fenced, the waiting fill is dropped, and the STOP
replays and completes FENCED.

Seen. The fill is issued once the write response has returned, reads the
stale copy in memory and installs it for a fenced block (fence check).

6.9 Operation chosen before a retry came back
----------------------------------------------

Found by the pipeline model with each retry record ended as soon as its
RES_RETRY reached the window.

Stimulus. A RESTART of block 1 misses and parks, and its fill is installed
with one pin. An EXPIRE of block 1, chosen while the RESTART was in flight,
reaches the pinned line and is answered RES_RETRY. The window replays the
RESTART, and in the cycle in which the EXPIRE's RES_RETRY arrives it loads a
HARVEST of block 1 into its issue register, from its state before that
result.

Expected. The HARVEST runs after the EXPIRE.

Seen. The replay has released the pin, the record has already ended, and the
HARVEST hits and executes ahead of the retried EXPIRE (O1 check). The record
must also check the first operation taken after its retry has reached the
window.

7 Test cases
============

The directed tests below follow from the counterexamples and decisions. The
leaf-cache testbench drives ``order_lcache_op`` and memory directly, and the
window testbench drives the leaf-cache interface from a model of it. Tests
PM-10 to PM-16 check memory errors and fence clears.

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
                   armed entry leaves as one LOST event, no read of X is ever
                   issued, and the parked operation completes FENCED.
PM-8    lcache     Prefetch of a block with no operation, then a miss on it
                   while the fill is outstanding. The operation parks on the
                   prefetch MSHR, the notice carries it, and its replay hits.
PM-9    order      STOP and EXPIRE of one armed slot in both window orders, each
                   with a miss. The STOP succeeds exactly when it is older, and
                   the START ends in exactly one event or one successful stop.
PM-10   top        Block B resident and dirty, its RESERVED slot in the stash
                   and no other slot free in the heap. Evict B with its write
                   response held, and issue a STOP of B, which waits for the
                   writeback. Write FENCE_CLEAR for B, which enters behind the
                   STOP, then a START, which takes B's slot. Answer the
                   writeback SLVERR and zero B. The STOP answers FENCED, the
                   clear must complete without a read of B, B must stay
                   fenced, and the START must end as exactly one LOST event.
                   A second FENCE_CLEAR must then unfence B with no further
                   LOST event (case 6.5).
PM-11   lcache     Fence B by a fill SLVERR while it holds an ARMED entry, then
                   issue OP_FENCE_CLEAR with the refill answered OKAY. The
                   clear parks and replays, delivers exactly one LOST event
                   with the entry's deadline, owner, tag and handle, leaves
                   every ARMED and RESERVED entry FREE with its generation,
                   and sends the unfence notice with the block's FREE count.
                   A later STOP of the old handle answers STALE.
PM-12   lcache     As PM-11 with the refill answered SLVERR. The clear
                   completes, B stays fenced, no LOST event is sent, the error
                   is reported, and a STOP of B still answers FENCED. A second
                   clear with OKAY then behaves as PM-11.
PM-13   lcache     START write of a fenced block, once fenced by a fill error
                   and once by a writeback error. No read of the block is
                   issued and the START is delivered as one LOST event with
                   its own deadline, owner, tag and handle.
PM-14   lcache     EXPIRE and HARVEST of a fenced block. No read is issued,
                   the EXPIRE writes no event and returns its pop marker, and
                   the HARVEST reserves no slot.
PM-15   lcache     All command MSHRs busy and the held ones free, then
                   OP_FENCE_CLEAR of a fenced block. The clear is answered
                   RES_RETRY and takes no held MSHR, and an EXPIRE miss issued
                   next still opens a held one.
PM-16   order      EXPIRE of block B parked, its fill notice after a fill
                   error, then FENCE_CLEAR of B entered behind it. The clear
                   must not be issued until the EXPIRE has its RES_DONE
                   (case 6.6).
PM-17   lcache     Case 6.9 with the window's choices made by hand
                   (RetryThenHeldIssue). The third operation is handed over
                   after the second one's RES_RETRY and must be answered
                   RES_RETRY and complete after it.
======= ========== ============================================================

8 Limits of the models
======================

The models leave out the points below.

* One slot per block, one set and one writeback entry. Several entries of a
  block, strobes, the block minimum and generations are not modelled.
* HARVEST results beyond one slot, update messages, gate and pop markers, the
  event buffer room check (for EXPIRE, fence clear and LOST events) and the
  RESTART merge of O9.
* Protection of prefetched lines. With one way, protection would forbid every
  install.
* The message model has one memory error anywhere and one more on a fence
  clear's refill, and one fence clear per run. Two errors anywhere were
  checked by hand (section 4). Error responses on event and producer-index
  writes, and the error log, are not modelled.
* The liveness check asks only that completion stays reachable from every
  state, so a retry loop that can always escape but need not is not found.
* The pipeline model has no memory errors, no fence clears and no prefetch,
  and its window issues without back-pressure from ingress and under the
  first issue rule. The retry shadow is kept in it, but at this size it
  passes without it too, because decision 4 holds issue while a fill waits.
* Sweep, reset in mid-traffic, and the window's held entries for EXPIRE and
  HARVEST.
