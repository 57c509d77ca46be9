=====================================
Uglich-TMU Protocol Models
=====================================

.. ============================================================================
.. protocol_models.rst
.. Murphi models of the window and leaf cache protocol
.. ============================================================================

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
one ordered channel. In ``make model`` it runs twice: with the window
issuing only the oldest operation of each block (``ISSUE_OLDEST``), the rule
in force before back-to-back issue, and as ``utm_message_b2b`` under the
back-to-back rules W1 to W3 at message level, cut down to fit the time limit
(section 4). The leaf cache holds its
tags, fence bits, MSHRs, fill buffers and writeback entry, and the allocator
keeps its free counts and stash from leaf results and fence notices. Memory
answers every outstanding read and write in any order, with OKAY or with an
error. A read error fences the block, and so does a write error, after which
software zeroes the block in memory. A fence cancels a prefetch of the block
that nothing has joined, also one that waits for the writeback whose error
fenced the block. Software writes FENCE_CLEAR, which
enters the window in its held entry and runs in the order of its block. A
result that the window does not expect for the entry it names, a replay that
misses or reaches a line without pins, and a fill notice whose count differs
from the parked operations are errors.

``utm_pipeline.m`` describes the window, the leaf cache and the pop loop
cycle by cycle. An operation passes a tag stage (verdict from tags, MSHRs,
pins, the retry rules of L2), a read stage (RAM read) and a write stage (RAM
write, result and update message). The window sees a result in the cycle
after the write stage, issues at most one operation every other cycle, and
follows the back-to-back rules W1 to W3 of the Uglich-TMU Unit Interfaces,
section 4.1, so several operations of one block can be in the leaf cache at
once. Update
messages pass one on-chip level, which holds one entry per block, and reach
the root register, one cycle for each step. The root decides pops as the
interface specifies. With none outstanding, a due root register whose
deadline the pop gate does not hold back starts a group of that deadline T
with an empty record. While pops are outstanding, the walk lists any block
outside the record whose level entry shows T, and the root may ask for an
EXPIRE of T for a listed block or for the block in the root register. An
update written to a block's level entry drops its listing, and the record
and the listings are cleared when the group ends, so a decision is never
filtered. A parked EXPIRE hides its block's level entry, and an executed
EXPIRE always sends the block minimum with its pop marker. An insert fixes its deadline from ``now`` and
takes its gate entry in the cycle it enters, and its gate marker rides in its
update message. ``now`` advances by at most one tick a cycle. All tables are
modelled: tags, in-flight counts per way, pins, MSHRs, the writeback entry,
level entries, the root register and the gate. Every decision of a cycle
reads the registers as they were at the clock edge. The walk's listing and
the taking of a prefetch are steps of their own between cycles, which read
the registers at the edge and cost far fewer rules than one more input of
every cycle.

An EXPIRE that misses while no MSHR is free parks in a waiting entry of the
leaf cache and takes the first MSHR that is free at a later clock edge.
While an EXPIRE waits, no other miss opens an MSHR and no prefetch is taken.

The walk lists a block for prefetch when its level entry shows a deadline
later than the current group's, or any deadline between groups, and the
prefetch carries that listed deadline. A prefetch opens any free MSHR with
nothing parked and is a hold until an operation of its block joins it. Its
fill is held in the MSHR with no way, and the number of holds is not
limited. A hold ends exactly once, by a join, which releases the fill to the
install, by a give-up or by its epoch.

A give-up is asked for by a waiting EXPIRE that no free MSHR and no drop
still to come will serve, and by a command that is below its share of the
MSHRs and finds none free. One give-up a cycle takes the hold listed for the
latest deadline among those not of the decided group, a hold being of the
decided group while a group is outstanding and the hold's listed deadline
is not later than the group's. A held
fill that gives up is dropped and frees its MSHR in that cycle. A hold whose
read is still out is marked instead and frees its MSHR when the read
returns, so that its read ID is not issued again while the read is out. The
epoch is an input of the cycle that may drop a held fill whose listed
deadline is due. When a join and a give-up or an epoch meet on one hold in
one cycle, the hold ends by the join only, and a give-up passed over stays
asked for.

``make model`` runs the pipeline model three times: at the sizes of section
2, as the priority instance (``utm_pipeline_priority``) with one MSHR for
both blocks and one prefetch, the smallest size at which an EXPIRE or a
command waits for a hold, and as the holds instance (``utm_pipeline_holds``)
with an MSHR and a prefetch for each block, so that two holds of different
listed deadlines are open at once.

2 Sizes
=======

Both models use the smallest size at which requests collide. Every operation
acts on the one slot of its block, so STOP, RESTART, START write, HARVEST,
EXPIRE and fence clear meet on the same entry. The sizes are listed below.

================================ ============= ====================== ================= =================
Item                             Message model Pipeline model         Priority instance Holds instance
================================ ============= ====================== ================= =================
Blocks (one set)                 2             2                      2                 2
Slots per block                  1             1                      1                 1
Ways                             1             1                      1                 1
MSHRs (held for EXPIRE)          2 (1)         2 (1)                  1 (0)             2 (1)
EXPIRE waiting entries           none          2                      2                 2
Writeback entries                1             1                      1                 1
Window entries                   3             2 commands, 2 EXPIREs  as pipeline       as pipeline
Held window entry (fence clear)  1             0                      0                 0
Operations per run               4             2 commands             1 command         1 command
Pops outstanding                 1             2                      2                 2
Pop-gate entries                 none          1                      1                 1
Values of ``now``                none          2 (0 and 1)            2 (0 and 1)       2 (0 and 1)
Timers at the start              none          0 or 1 per block       0 or 1 per block  0 or 1 per block
Fence clears per run             1             0                      0                 0
Prefetches per run               1             0                      1                 2
Holds open at once               none          none                   at most 1         at most 2
Listed deadlines                 none          none                   0 and 1           0 and 1
Memory errors per run            1             0                      0                 0
Errors on a fence clear's refill 1             0                      0                 0
================================ ============= ====================== ================= =================

A set of two ways never needs a victim with two blocks, so the set has one way
and every install of one block evicts the other. A slot holds FREE, RESERVED
or ARMED and a one-bit deadline. START arms the slot at deadline 0, RESTART
moves the deadline to the other value, and EXPIRE pops deadline 0, so a
RESTART ahead of an EXPIRE changes its outcome. A HARVEST is entered for a
block with a free count and hands its slot to the stash when it finds it
FREE. A START enters only with a stash slot, and at most one EXPIRE is in the
window. The two blocks are a scalarset, so the verifier explores one of each
pair of mirrored states.

In the pipeline model a slot is FREE or ARMED with a deadline of 0 or 1.
START arms it at ``now`` plus 0 or 1, RESTART moves it to ``now`` plus 1,
and an EXPIRE of T frees it when its deadline is T. EXPIREs come from the
root and do not count against the operations. A run starts from every
combination of a timer or none in each block, with the level and root in
step and no block resident. Without these starts, a miss on a block with a
live timer while the command MSHR is open for another block would need a
third block and a fourth command. Runs with three commands passed 1.6
million states in their safety pass alone, and a run with two gate entries
took 372 s, so both were cut down to this size. The blocks are a plain range, because ties
in the level go to the lower block.

With an MSHR for each block, an EXPIRE never finds every MSHR open for other
blocks, so the waiting entries are reached only in the priority instance.
There a command miss or a held prefetch fill of one block holds the MSHR
that the EXPIRE of the other block needs, and operations of the EXPIRE's
block merge into its waiting entry. A command that competes with a waiting
EXPIRE for a freed MSHR needs a third block, because the block that freed
it is resident afterwards. Three blocks take the model past the time limit,
so that race is left to the leaf cache test PM-20. The priority instance has
one command, because with two its progress pass runs far past the time
limit (section 4). The prefetch or an EXPIRE of the other block then holds
the MSHR, and the one command is the operation behind the waiting EXPIRE.

Give-ups are reached only in the priority instance. With an MSHR for each
block, a waiting EXPIRE or a command below its share always finds a free
MSHR or the one of its own block, which it joins. In the priority instance
the one MSHR holds a hold of one block while an EXPIRE or the command of the
other block waits for it, and an operation of the hold's block can join it
in the cycle of the give-up. The holds instance has the holds of both
blocks open at once, listed for 0 and 1, and checks joins and epochs on
them. Which hold gives up first needs two holds outside the decided group
and a third block that waits, and with two values of ``now`` every hold
outside the decided group is listed for 1, so the order is not exercised. A
run with three blocks, two MSHRs, two prefetches and one command was stopped
after 279 s, far from its end, so the order is left to the leaf cache test
of the give-up order (finding E12 of the Uglich-TMU Design Review Record).

In the message model a fill's install may come any number of steps after
its data, which stands for a hold, and no hold is dropped. A fence can meet
a prefetch there only while the prefetch waits for the writeback that
fails, because a read error ends the fill that it answers and a fenced block
is never resident.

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
O4           No read of a block is outstanding, filled or held while a
             writeback of the block is outstanding, also after a write error.
Read IDs     No read is issued under a read ID (the MSHR number) whose
             earlier read has not returned (pipeline model).
Holds        Every hold ends exactly once, by a join, a give-up or its
             epoch. No fill is dropped while an operation is parked on its
             MSHR, so a join always finds its data when its replay runs
             (pipeline model).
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
Parking      A parked operation has an open MSHR of its block, a waiting
             EXPIRE entry of its block (pipeline model) or a fill notice of
             its block on the way. A waiting EXPIRE's block has no line and
             no MSHR.
O6           At quiescence (window, pipeline and messages empty, no pop
             outstanding) every level entry equals the minimum of its
             block, and the root register equals the minimum of the level,
             so no hidden entry survives (pipeline model).
O7           An EXPIRE frees no timer before ``now`` reaches its deadline,
             and the deadlines of the timers it frees never decrease from
             one EXPIRE to the next (pipeline model).
Markers      A pop marker reaches the root only while a pop is outstanding,
             and a gate marker only for a gate entry that is held.
Progress     From every reachable state a state is reachable in which every
             operation, fence clear included, has completed and nothing is in
             flight (rumur liveness). A retry loop with no way out fails it.
             In the pipeline model that state must also have ``now`` at its
             last value, every command entered and no ARMED timer left, so a
             stuck hidden entry, a stuck gate entry, a pop that never
             issues or an EXPIRE that never gets an MSHR fails it too.
============ ==================================================================

The pipeline model also has cover statements, each of which must be reached
or the run fails: two pops of one deadline out with one EXPIRE parked, a
hidden entry of a block with a live timer, an insert of deadline T behind a
parked EXPIRE of T (the case of R21), a STOP behind an EXPIRE of its block,
two operations of one block in the pipeline, two retried operations of one
block, an operation retried on a line pinned for replays, a group
outstanding across a tick and a block listed by the walk during a group.
The priority instance must also reach an EXPIRE waiting for an MSHR, an
operation merged into a waiting EXPIRE, a prefetched fill held while an
EXPIRE waits, a hold of the decided group kept while an EXPIRE waits, a
hold given up while its read is out, a hold given up for a command, a join
and a give-up meeting on one hold in one cycle, and a join that keeps the
read of a hold given up while reading. Every instance with prefetches must
reach a join and an epoch meeting on one hold in one cycle, and the holds
instance must reach two holds of different listed deadlines open at once.
An instance that cannot reach a statement counts it as reached, and so does
a run with the decision that it needs switched off. The message model must
reach a prefetch that waits for the writeback of its block.

4 Results
=========

The runs below were made with ``make model`` on 4 threads
(``MODEL_THREADS``) while other jobs kept the machine loaded (a load average
of about 15 on 8 cores), and ``make model`` took 7 min 45 s in all. The
liveness pass of rumur runs on one thread and takes most of the time. The
rows with a switch changed were run with ``make model-NAME`` and
``MODEL_SET``. A run that stops on a safety error reports only the states
it explored up to the error.

============================================================= ========= =========== ======== =========
Model                                                         States    Rules fired Time (s) Result
============================================================= ========= =========== ======== =========
utm_message                                                   2,064,002 5,859,249   90       pass
utm_message_b2b                                               366,124   887,297     14       pass
utm_pipeline                                                  410,928   1,350,638   91       pass
utm_pipeline_priority                                         99,374    316,072     48       pass
utm_pipeline_holds                                            272,921   980,168     191      pass
utm_pipeline_priority, ``GIVE_UP`` and ``EPOCH`` off          69,519    189,993     23       case 6.12
utm_pipeline_priority, ``JOIN_WINS`` and ``EPOCH`` off        5,196     11,537      1        case 6.13
utm_pipeline_priority, ``JOIN_WINS`` off                      1,968     4,151       0        case 6.13
utm_pipeline_priority, ``DROP_ON_RETURN`` off                 7,039     16,051      0        case 6.14
utm_pipeline_priority, ``EPOCH`` off                          83,662    243,183     27       pass
utm_pipeline_priority, ``DECIDED_BY_GROUP`` and ``EPOCH`` off 75,178    208,090     22       case 6.15
utm_pipeline_holds, ``EPOCH`` off                             169,317   542,194     94       pass
utm_message, ``FENCE_CANCELS_PREFETCH`` off                   65,750    142,953     1        case 6.16
============================================================= ========= =========== ======== =========

The default instance of the pipeline model has no prefetch, and its states
are those of the model before the held fills. When ``DECIDED_BY_GROUP``
became the default, the priority and holds instances and every priority
row with a switch changed were run again, with ``make model-NAME`` on 4
threads while other jobs loaded the machine. The other rows are from the
earlier runs. The switch does not act on the message model or on the
default pipeline instance, and the holds row with the epoch off was run
with it on. Both instances with prefetch pass with the epoch on and off, so
no progress rests on the epoch. Under the earlier rule of decision 33 the
priority instance fails its progress check with the epoch off (case 6.15).
Every cover statement was reached in each passing run.

The runs below were made with the previous version of the models, before
the held-fill rules, and were not repeated for this release. The
``GIVE_UP`` row then found case 6.12 with the epoch still in place, because
a hold could be dropped only while no EXPIRE waited.

====================================== ========== =========== ======== ============
Model                                  States     Rules fired Time (s) Result
====================================== ========== =========== ======== ============
utm_pipeline, ``LIST_DROP`` off        420,390    1,387,334   455      pass, by hand
utm_pipeline_priority, ``GIVE_UP`` off 100,394    295,931     61       case 6.12
utm_pipeline_priority, two commands    1,210,000  2,180,124   460      stopped
utm_message_b2b, four operations       2,354,347  6,051,416   366      pass, by hand
utm_message_b2b, prefetch              3,041,255  8,207,174   733      pass, by hand
utm_message_b2b, full size             11,862,306 33,260,925  1,601    pass, by hand
====================================== ========== =========== ======== ============

``utm_message_b2b`` is the message model under the back-to-back rules W1 to
W3 and L2. It sets ``ISSUE_OLDEST`` off and ``RETRY_SHADOW`` and
``REISSUE_AFTER_YOUNGER`` on, ``CHANNEL`` to 8, because the shadow markers
overflow a channel of 6, and ``CLEAR_AFTER_RESULTS`` on (decision 23). At the
full size of section 2 it passes, but its progress pass runs far past the
time limit, so ``make model`` runs it with three operations and no
prefetch. That instance keeps the memory error, the fence clear and the
error on its refill of section 2, with three operations of two blocks in
place of four. It leaves out an MSHR opened by a prefetch between a
RES_RETRY and the issue behind it (the second form of case 6.1), which the
runs by hand with the prefetch cover. The rows named four operations and
prefetch keep one of the two cuts each. The window's form keeps at most one follower of a block in
its issue buffer, because the leaf cache's retry record covers one
handshake. The message model lets any number of operations of a block
follow one in flight and shadows every one of them until the window has
seen the RES_RETRY, so it checks a wider set of issue orders. That the
record gives the same answers as the shadow for the one follower is argued
from the window's rule and is not checked by the model.

The priority instance with two commands passed its safety pass (1,210,000
states in 271 s) and was stopped in its progress pass, with most of its
constraints left. The run with ``LIST_DROP`` off passes every property, so
a stale listing is harmless.

The runs below were made with still earlier versions of the models, before
the walk listings and the waiting entries, and were not repeated.

====================================== ========== =========== ======== =========
Model                                  States     Rules fired Time (s) Result
====================================== ========== =========== ======== =========
utm_message, two memory errors         2,750,540  7,887,211   285      pass
utm_pipeline, ``SHADOW`` = 0           120,517    360,750     8        case 6.9
utm_pipeline, ``GATE_LAG`` = 1         198,195    562,483     15       case 6.10
utm_pipeline, ``EXPIRE_SENDS`` off     172,428    509,248     17       case 6.11
utm_pipeline, ``SHADOW`` = 2           119,951    361,000     13       case 6.9
utm_pipeline, ``HIDE`` off             355,497    1,112,730   37       cover missed
utm_message, back-to-back, clear early 154,365    364,635     3        case 6.6
====================================== ========== =========== ======== =========

The first of them changes ``MEM_ERRORS`` to 2. The last sets the
back-to-back constants with ``CLEAR_AFTER_RESULTS`` off and finds case 6.6
again. With ``HIDE`` off the pipeline model misses only the cover statement
of a hidden entry and breaks no safety property, so none depends on miss
hiding. Its progress pass did not run, because rumur stops at the missed
cover. Cases 6.5 to 6.8 of section 6 were found by runs of the safety
properties alone, each with one switch of the model changed.

5 Decisions
===========

The protocol text leaves the points below open. The models take these
choices, and both pass with them. Points 1 to 8 were taken for the first
issue rule. Points 9 to 16 come with memory errors and fence clears,
points 17 to 23 with back-to-back issue and pops of one deadline in flight
together, and points 28 to 36 with held prefetch fills that give up.

1. Retry shadow. When the leaf cache answers RES_RETRY to an operation of a
   block, it answers RES_RETRY to every later operation of that block that is
   not a replay, until the window has seen the first RES_RETRY. In the
   pipeline this lasts 3 cycles after the tag-stage verdict (constant
   ``SHADOW``), which is the time from the verdict to the first issue that
   knows of it. Under the oldest-operation issue rule no later operation of
   the block can be in the leaf cache, so the message model leaves the shadow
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

17. Retry rule of L2 under back-to-back issue. The pipeline rule alone (an
    older operation of the block in the read or write stage was answered
    RES_RETRY) is not enough. An operation issued in the cycle in which the
    older result leaves the write stage reaches the tag stage after it, and
    can take a held MSHR and park behind a retried operation (case 6.9,
    R26). The model keeps the time-based rule for 3 cycles from the verdict
    (``SHADOW``), which covers every issue made before the window has seen
    the result. With 2 cycles the model finds case 6.9 again, so 3 is the
    least count at this timing. The RTL's count must be taken from its own
    latency. Replays pass both rules, as they pass the shadow in decision 2.
    The first sentence of L2 can be read as covering replays too, which
    would only retry a replay behind a younger retried operation for
    nothing.
18. Pop gate alignment. The root judges a deadline due against the same
    ``now`` from which an insert accepted in that cycle fixed its deadline,
    and sees the insert's gate entry from the next cycle on. A gate that
    lags the root by one more cycle lets the root decide a later deadline
    over an insert of duration 0 accepted just before a tick (case 6.10,
    R27), so ``GATE_LAG`` is 0.
19. The hiding update of a parked EXPIRE leaves the leaf cache with its
    RES_PARKED result, from the write stage, and is the only update message
    of that cycle. Operations parked ahead of the EXPIRE may send their own
    updates in between, and the EXPIRE's update comes last in block order.
20. An executed EXPIRE sends the block minimum with its pop marker even when
    the minimum is unchanged (``EXPIRE_SENDS``). Without it a hidden entry
    stays not valid after its EXPIRE whenever the EXPIRE leaves the
    minimum stored at the fill unchanged (case 6.11).
21. Pops within a group are not held back by the pop gate. With decision 18
    no gate entry earlier than T can exist while the group of T is
    outstanding, and the event order check passes without that hold.
22. The root's record of popped blocks is cleared at every decision made
    with no pop outstanding (R21), and a block that shows T again after its
    EXPIRE ran is popped by the next group. The model reaches the insert of
    deadline T behind a parked EXPIRE of T (cover statement) and passes.
23. Fence clear timing under back-to-back issue. The window may issue a
    FENCE_CLEAR behind an operation of its block whose RES_PARKED is still
    on its way. If the fill error and the clear's entry both fall in that
    gap, the older operation's replay runs on the clear's refill (case 6.6).
    Software reacts to a fill error through the error log and a register
    write, which takes far longer than a result takes to reach the window,
    so the message model lets software write FENCE_CLEAR only while no
    result is on its way (``CLEAR_AFTER_RESULTS``). The design relies on
    that, and the window can make it certain by holding a FENCE_CLEAR until
    every operation of its block issued before it has its result.
24. An EXPIRE that finds no MSHR free is answered RES_PARKED and waits in
    the leaf cache instead of being retried. The window issues the oldest
    ready operation first, and commands retried for want of an MSHR are
    older than the EXPIRE, so a retried EXPIRE might not come back while the
    MSHR kept for it stood free. Operations of its block merge into the
    waiting entry, and the entry takes an MSHR with its parked count, so the
    fill notice and the pins follow as for any miss.
25. While an EXPIRE waits, no other miss opens an MSHR and no prefetch is
    taken. The oldest waiting EXPIRE takes the first MSHR that is free at a
    clock edge, so a miss decided in the same cycle never competes for it.
26. A held prefetch fill gives its MSHR up to a waiting EXPIRE and to a
    command that finds no shared MSHR free (``GIVE_UP``). Without it the
    hold keeps the only MSHR until its epoch. Because the progress check
    asks only that completion stays reachable, which the epoch ensures, the
    case is found with ``GIVE_UP`` and ``EPOCH`` both off (case 6.12).
27. A walk listing is dropped when an update is written to its block's
    level entry (``LIST_DROP``), and the listings are cleared with the record
    when the group ends. A stale listing costs at most an EXPIRE that finds
    nothing, and the model passes with ``LIST_DROP`` off too (section 4).
28. A give-up may come any number of cycles after the need for it, which
    covers every latency of the design's give-up logic. A waiting EXPIRE
    needs one while the waiting entries outnumber the free MSHRs and the
    drops still to come, so a hold given up while reading serves one
    waiting EXPIRE, and no second hold gives up for it. A command asks for
    one when its miss is answered RES_RETRY while commands hold fewer than
    their share, no MSHR is free, no drop is to come and some hold may give
    up. Its request is served once, and a command retried again asks again.
29. A hold that a join and a give-up meet in one cycle ends by the join
    (``JOIN_WINS``), as the interface requires. The give-up of that cycle
    is passed over rather than moved to the next candidate in the same
    cycle, and stays asked for, so the next candidate gives up in a later
    cycle if the need remains. The epoch follows the same rule. Without it
    the hold ends twice, and its fill is dropped with the joined operation
    parked on its MSHR (case 6.13).
30. A hold that gives up is dropped and frees its MSHR in the cycle of the
    give-up. The design installs it unprotected where a way can take it.
    That install is the install of a joined fill, which the model checks
    already, and a join that meets such an install is harmless, so only
    the drop is modelled.
31. A hold whose read is still out, or still waits for a writeback, is
    marked when it gives up and frees its MSHR when the read returns
    (``DROP_ON_RETURN``). An operation that joins a marked hold before then
    clears the mark, and the fill goes on as an ordinary miss. Without the
    mark the freed MSHR is opened again while the old read is out (case
    6.14).
32. The epoch is an input of the cycle that drops a held fill whose listed
    deadline is not later than ``now``. The model counts no cycles, so the
    epoch may fall at any time once that deadline is due, which includes
    the 1,024 cycles of the design.
33. A hold is of the decided group while a group is outstanding and its
    listed deadline is not later than the group's (``DECIDED_BY_GROUP``, on
    by default). The design takes the group from the root on
    ``root_lcache_group_valid`` and ``root_lcache_group_deadline`` and asks
    for equality with the group's deadline. A hold listed for an earlier
    deadline belongs to a group that has already ended. The model keeps
    such a hold as well, and the design's equality was not run in the
    model. With the rule both the priority and the holds instance pass with
    the epoch switched off, so no progress rests on the epoch. Under the
    earlier rule a hold was of the decided group once its listed deadline
    was not later than ``now``, and a hold of the next group then never gave
    up after its tick (case 6.15).
34. The walk lists a block for prefetch from its level entry as the clock
    edge left it. A listing made before an update of the block reaches the
    level gives a hold whose listed deadline the block no longer has. Every
    operation of the block joins the hold, so such a hold ends like any
    other.
35. A command takes only a shared MSHR, which in the models is the limit of
    MSHRS minus the held count on the MSHRs open for commands. A command
    below that limit can therefore take any MSHR that a give-up frees, and
    a command at the limit asks for no give-up.
36. In the message model a fence cancels a prefetch of its block that
    nothing has joined (``FENCE_CANCELS_PREFETCH``), as decision 6 cancels
    the fill of an operation. Without it a prefetch that waits for the
    writeback that fails reads the stale copy of a fenced block (case
    6.16). With the cancel, a fence clear never finds a copy of its block
    on chip, so the invalidation that the design makes before the clear's
    refill is never needed at this size, and every timer of a fenced block
    is delivered LOST exactly once (the O8 and fence checks).

6 Counterexamples
=================

Each case below was found with the decision named in it switched off. The
constants ``RETRY_SHADOW``, ``ISSUE_OLDEST``, ``REISSUE_AFTER_YOUNGER``,
``CLEAR_AFTER_RESULTS``, ``CLEAR_FENCE_AT_ENTRY``, ``ERROR_NOTICE``,
``WB_ERROR_CANCELS_FILL`` and ``FENCE_CANCELS_PREFETCH`` (message model),
``SHADOW``, ``GATE_LAG``, ``EXPIRE_SENDS``, ``INSTALL_INTERLOCK``,
``INSTALL_PRIORITY``, ``EXPIRE_FIRST``, ``GIVE_UP``, ``LIST_DROP``,
``JOIN_WINS``, ``DROP_ON_RETURN``, ``EPOCH`` and ``DECIDED_BY_GROUP``
(pipeline model) switch them, for example
``make model-utm_pipeline MODEL_SET="SHADOW=0"``. Cases 6.2 and 6.3 were
found by the earlier pipeline model, which issued by the first issue rule
and had no pop loop, and are kept by decisions 3 and 4 in the present one.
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

6.9 Parked EXPIRE behind a retried STOP
---------------------------------------

Found by the pipeline model with only the pipeline rule of L2
(``SHADOW`` = 0), under the back-to-back rules W1 to W3.

Stimulus. Block 0 holds a timer of deadline 0 and block 1 one of deadline 1,
and neither is resident. A STOP of block 1 misses and opens the one command
MSHR. A STOP of block 0 is issued behind it, misses, and is answered
RES_RETRY because no command MSHR is free. The root decides deadline 0 for
block 0, and its EXPIRE enters and is issued in the cycle in which the
STOP's result leaves the write stage.

Expected. The EXPIRE is answered RES_RETRY like the STOP, both are issued
again in window order, and the STOP stops the timer, so the EXPIRE finds
nothing.

Seen. The EXPIRE reaches the tag stage after the STOP has left the pipeline,
so the pipeline rule does not apply. It opens the held MSHR and parks, and
its fill returns at once. The reissued STOP meets the line pinned for the
EXPIRE's replay and is retried, and the EXPIRE's replay, issued while the
STOP is in flight, executes first. The timer expires although the older
STOP should have stopped it (O1 check). When the window has taken in the
EXPIRE's RES_PARKED before the STOP is issued again, the window instead holds
a retried STOP older than a parked EXPIRE of its block (W1 to W3 check). W1
then holds the replay behind the STOP, the STOP keeps meeting the pinned
line, and the pop of block 0 never returns.

6.10 Insert of duration 0 missed by a late pop gate
---------------------------------------------------

Found by the pipeline model with the gate one cycle late (``GATE_LAG`` = 1).

Stimulus. Block 1 holds a timer of deadline 1 and the root shows it, and
``now`` is 0. A START of duration 0 is accepted into block 0 in the cycle
before the tick, so its deadline is 0 and it takes a gate entry.

Expected. The root holds its pop until the START's gate marker has passed
the level, then pops block 0 at 0 and block 1 at 1.

Seen. In the cycle after the tick the root is due and the late gate shows
no entry, so the root decides 1 and expires block 1. The START's timer then
reaches the root and expires with deadline 0 after the event of deadline 1
(O7 check).

6.11 Hidden entry left after an EXPIRE that freed nothing
---------------------------------------------------------

Found by the pipeline model without decision 20 (``EXPIRE_SENDS`` off).

Stimulus. Block 0 holds a timer of deadline 0, which the root shows as due,
and block 1 a timer of deadline 1. A RESTART of block 0 to deadline 1 misses,
parks and replays. In the cycle in which it executes, the root decides 0 for
block 0 from the register that still shows 0, and the EXPIRE of 0 enters.
A STOP of block 1 is installed ahead of the EXPIRE and evicts block 0, so the
EXPIRE misses, parks and hides block 0. The refill stores the minimum 1.

Expected. When the EXPIRE has run, the block's level entry equals the
block's minimum.

Seen. The EXPIRE frees nothing, its minimum equals the one stored at the
fill, and only its pop marker is sent, so block 0's entry stays not valid
while the block holds a timer of 1 (O6 check at quiescence).

6.12 EXPIRE held up by a prefetch of the next deadline
------------------------------------------------------

Found by the priority instance without decision 26 (``GIVE_UP`` off), with
the epoch switched off (``EPOCH`` off).

Stimulus. Block 1 holds a timer of deadline 0 and block 0 one of deadline
1, and neither is resident. A RESTART of block 1 is issued, and a prefetch
of block 0, listed for 1, takes the only MSHR. The RESTART misses and is
answered RES_RETRY. The root then decides deadline 0 and pops block 1,
whose EXPIRE enters behind the RESTART.

Expected. The hold of block 0 gives its MSHR up, the RESTART takes it, the
EXPIRE of block 1 runs and the group of deadline 0 ends.

Seen. The hold keeps the MSHR, and the RESTART and the EXPIRE behind it
wait with no way on (progress check). In the design only the hold's epoch
ends the wait, and no later group can be decided meanwhile. With commands
holding the other MSHRs, as in the design under load, prefetches of the
next deadline then starve the current group. The earlier model found the
same case with the EXPIRE itself waiting for the MSHR.

6.13 Hold ended by a join and a give-up
---------------------------------------

Found by the priority instance without decision 29 (``JOIN_WINS`` off),
with the epoch switched off.

Stimulus. Block 1 holds a timer of deadline 0 and block 0 one of deadline
1, and neither is resident. The root pops block 1 for deadline 0, and a
STOP of block 0 enters behind the EXPIRE. The EXPIRE is issued, a prefetch
of block 0 listed for 1 takes the only MSHR, and the EXPIRE misses and
waits for an MSHR. The prefetch's read returns and its fill is held. Two
cycles later the STOP of block 0 joins the hold at the tags in the cycle in
which the give-up for the waiting EXPIRE chooses that hold.

Expected. The hold ends by the join. The fill is installed, the STOP
replays and stops the timer, and the EXPIRE of block 1 takes the MSHR once
the install has freed it.

Seen. The hold ends twice (holds check), and the give-up drops the fill
while the STOP is parked on its MSHR, so the STOP waits for a fill notice
that never comes. With the epoch on, the run stops earlier on the same
check in a second form: block 0 holds a timer of deadline 0 and is
prefetched for 0, and its STOP joins the hold in the cycle in which the
hold's epoch falls.

6.14 Read ID reused while its read is out
-----------------------------------------

Found by the priority instance without decision 31 (``DROP_ON_RETURN``
off).

Stimulus. Block 1 holds a timer of deadline 0 and block 0 one of deadline
1, and neither is resident. The root pops block 1 for deadline 0, and a
STOP of block 0 enters behind the EXPIRE. A prefetch of block 0, listed for
1, takes the only MSHR and issues its read under ID 0. The EXPIRE misses
and waits, and the give-up chooses the hold of block 0 while its read is
still out.

Expected. The hold is marked and frees its MSHR when its read returns. Only
then does the EXPIRE take the MSHR and read block 1 under ID 0.

Seen. The MSHR is freed at once, and at the next clock edge the waiting
EXPIRE takes it and issues its read of block 1 under ID 0 while the read of
block 0 is out (read ID check). Reads of one ID return in order, so the
data of block 0 would fill the MSHR of block 1.

6.15 Hold of the next deadline kept after its tick
--------------------------------------------------

Found by the priority instance under the earlier rule of decision 33
(``DECIDED_BY_GROUP`` off), with the epoch switched off. The rule of
decision 33 fixes it.

Stimulus. Block 0 holds a timer of deadline 1 and block 1 one of deadline
0, ``now`` is 0, and neither block is resident. A STOP of block 1 enters
and is issued, and a prefetch of block 0, listed for 1, takes the only
MSHR. The STOP misses, finds no MSHR free and asks for a give-up, and
``now`` ticks to 1 in the same cycle. In the next cycle the root decides
deadline 0 and pops block 1, whose EXPIRE enters behind the STOP.

Expected. The hold of block 0 belongs to the group of deadline 1, which
cannot be decided before the group of 0 ends, so it gives its MSHR up to
the STOP. The STOP and the EXPIRE of block 1 run, the group of 0 ends, and
the EXPIRE of block 0 for deadline 1 misses.

Seen. The hold's listed deadline is no longer later than ``now``, so it
counts as of the decided group and never gives up. The STOP is retried,
the EXPIRE waits behind it, and the EXPIRE that would join the hold cannot
be decided before the group of 0 ends (progress check). In the design only
the hold's epoch, 1,024 cycles after the tick of 1, ends the wait, so the
events of deadline 0 reach their ring about three ticks late. By the same
reasoning, an EXPIRE of the current group that starts to wait for an MSHR
after the tick waits on such holds too. The run passes with
``DECIDED_BY_GROUP`` on, and PM-23 repeats the case in the leaf cache.

6.16 Prefetch of a block fenced by its writeback
------------------------------------------------

Found by the message model without decision 36
(``FENCE_CANCELS_PREFETCH`` off).

Stimulus. A HARVEST of block 1 executes and leaves the block dirty. The
fill of block 0 evicts block 1 into the writeback entry, and a prefetch of
block 1 opens an MSHR that waits for that writeback (O4). The writeback is
answered SLVERR, which fences block 1.

Expected. The prefetch is cancelled with the fence, no read of block 1 is
issued, and the block stays out of the cache until a fence clear refills
it.

Seen. The prefetch's read is issued once the write response has returned
and reads the stale copy of a fenced block (fence check). In the form found
in review the design goes on to install the block, and a later fence clear
delivers its timer as LOST a second time.

7 Test cases
============

The directed tests below follow from the counterexamples and decisions. The
leaf-cache testbench drives ``order_lcache_op`` and memory directly, and the
window testbench drives the leaf-cache interface from a model of it. Tests
PM-10 to PM-16 check memory errors and fence clears. Cases of the leaf cache
run in its directed bench (the test-lcache_d* targets) or in its random
bench (test-lcache_random_*), cases of the window in the test-order_d*
targets, and top-level cases on the measurement build.

PM-3 has two parts. The first runs alone in test-order_protocol_d4_l2, whose
leaf-cache model breaks the result order on purpose. That target passes only
when the cocotb test passes and the run then ends on the checker assertion
``a_result_in_order`` and on no other. PM-11 is run by two tests, because
the memory check of test_fence_clear is void where the cache has one set,
and test_fence_clear_refill_error makes that check at every size once it has
seen the block evicted. GroupBeyondHeldMshrs (PM-22) checks every event of
the group and of the next deadline against the 2-tick bound rather than the
hold limit of a prefetch fill. Cases 6.13, 6.14 and 6.16 have no directed
test yet.

The test and make target of each case are listed below.

======= ================================================= =============================
Case    Test                                              Target
======= ================================================= =============================
PM-1    HarvestStartStop                                  test-lcache_random_*
PM-2    RetryThenFreedMshr, RetryThenFailedFill           test-lcache_random_*
PM-3    test_done_behind_retry                            test-order_protocol_d4_l2
PM-3    test_retry_reissued_first                         test-order_d*
PM-4    InstallUnderHit                                   test-lcache_random_*
PM-5    FillAmongRetries                                  test-lcache_random_*
PM-6    FillErrorInFlight                                 test-lcache_random_*
PM-7    FillAfterWriteback, WritebackError                test-lcache_random_*
PM-8    MissOnPrefetch                                    test-lcache_random_*
PM-9    test_expire_against_stop_and_restart              test-order_d*
PM-10   ClearAheadOfWritebackError                        test-top-measure-fences-ahead
PM-11   test_fence_clear, test_fence_clear_refill_error   test-lcache_d*
PM-12   test_fence_clear_refill_error                     test-lcache_d*
PM-13   test_lost_start_each_fence                        test-lcache_d*
PM-14   test_fill_error_fence                             test-lcache_d*
PM-15   test_fence_clear_mshr_pool                        test-lcache_d*
PM-16   test_clear_behind_parked_expire                   test-order_d*
PM-17   StopRetryAtExpiry                                 test-top-measure-models
PM-18   ZeroDurationAtTick                                test-top-measure-models,
                                                          test-top-d4l2-models
PM-19   RestartAtMissedPop                                test-top-measure-models
PM-20   test_expire_register_priority                     test-lcache_d*
PM-21   test_held_fill_gives_up                           test-lcache_d*
PM-22   GroupBeyondHeldMshrs                              test-top-measure-group-races
======= ================================================= =============================

The stimulus and checks of each case are as follows.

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
                   must not be issued before the EXPIRE's replay has been
                   issued (W1, W3), and must complete after it (case 6.6).
PM-17   top        Measurement build. Command misses on other blocks hold all
                   14 command MSHRs. Block B is not resident and holds a
                   timer due at the next tick. A STOP of the timer is
                   accepted in one of the cycles from eight before to eight
                   after that tick, one run per cycle, so that it is retried
                   while the EXPIRE of B is issued right behind it. Every run
                   must end within the cycle watchdog, the timer must end
                   exactly once, and the window checker must see no
                   operation executed ahead of an older one of its block and
                   no retried operation older than a parked one (case 6.9).
PM-18   top        PRESCALE 1, then 2. Block B1 holds a timer of deadline n + 1
                   at the root. A START of duration 0 into block B0 is
                   accepted in one of the cycles from three before to one
                   after the tick to n + 1, one run per cycle. When its
                   deadline is n, its EXPIRED event must be written before
                   the event of n + 1 (case 6.10).
PM-19   top        Measurement build. Block B holds one timer, due at tick T,
                   and traffic on other blocks of its set keeps B out of the
                   cache. A RESTART moves the timer to T + 5 and is accepted
                   in one of the cycles around the tick to T, one run per
                   cycle, so that the root pops B from the entry that still
                   shows T and the EXPIRE misses. The timer must expire at
                   T + 5, and at quiescence every level entry must equal its
                   block's minimum (case 6.11).
PM-20   lcache     The 14 command MSHRs open for command misses with their
                   reads held, two EXPIRE misses on the held MSHRs, then a
                   third EXPIRE miss, which must be answered RES_PARKED and
                   read nothing. A command miss on another block is
                   retried. When the first command fill is installed, the
                   freed MSHR must read the waiting EXPIRE's block, and the
                   command must keep being retried (decisions 24 and 25,
                   ``test_expire_register_priority``).
PM-21   lcache     Two prefetches listed for two later deadlines take the
                   held MSHRs and their fills are held, and 14 command misses
                   hold the command MSHRs. An EXPIRE miss must park and wait,
                   the held fill listed for the later deadline must give its
                   MSHR up and install without protection, and the freed
                   MSHR must read the EXPIRE's block (case 6.12,
                   ``test_held_fill_gives_up``).
PM-22   top        Measurement build. Command misses hold the 14 command
                   MSHRs, a group has more missing blocks than the two
                   reserved MSHRs, and prefetches of the next deadline are
                   in flight.
                   Every EXPIRE of the group must complete before any held
                   prefetch fill's time limit, and the group must end within
                   one fill round trip after its last MSHR frees (case 6.12).
PM-23   lcache     The group of T is outstanding, one hold is listed for T
                   and two for later deadlines that are already due, and 13
                   command misses hold the other MSHRs. A STOP miss must be
                   retried until the hold listed for the latest deadline
                   gives up, and a waiting EXPIRE of T must take the MSHR of
                   the other due hold. The hold of T must stay held until its
                   EXPIRE joins it, with one read (case 6.15,
                   ``test_due_hold_of_next_group_gives_up``).
======= ========== ============================================================

8 Limits of the models
======================

The models leave out the points below.

* One slot per block, one set and one writeback entry. Several entries of a
  block, strobes and generations are not modelled, and the message model
  has no block minimum.
* In the message model: HARVEST results beyond one slot, update messages,
  gate and pop markers, the event buffer room check (for EXPIRE, fence clear
  and LOST events) and the RESTART merge of O9. Under the back-to-back
  rules ``make model`` runs it with three operations and no prefetch, and
  the larger instances of section 4 were run by hand. The window's limit of
  one follower of a block in its issue buffer is not modelled (section 4).
* Protection of prefetched lines. With one way, protection would forbid every
  install. A prefetch of a resident block, which protects its line, is
  therefore not modelled either.
* The order in which holds give up is not exercised (section 2). A hold
  that gives up is always dropped (decision 30), and its epoch falls at any
  time after its listed deadline (decision 32), so no bound on how long a
  hold or an operation waiting for it lasts is checked. The priority
  instance has one command, so a command's give-up and an EXPIRE's never
  compete for one hold.
* The message model has one memory error anywhere and one more on a fence
  clear's refill, and one fence clear per run. Two errors anywhere were
  checked by hand (section 4). Error responses on event and producer-index
  writes, and the error log, are not modelled.
* The liveness check asks only that completion stays reachable from every
  state, so a retry loop that can always escape but need not is not found.
* The pipeline model has no memory errors, fence clears, sweeps, HARVEST or
  stash (a START takes any slot that is FREE in window order) and no
  RESTART merge, so a give-up asked for by a HARVEST or a sweep operation
  and the cancel of a hold by a fence are not modelled there. Prefetches
  and holds appear only in the priority and holds instances. The walk
  lists blocks from one on-chip level with a latency of one cycle, so its
  descent through several levels, its idle read cycles, the list's size
  limit and the prefetch lead are left out. The model has two pops rather than
  sixteen and a gate of one entry, so a second insert waits at entry while
  the first is in flight.
* The race of a command and a waiting EXPIRE for a freed MSHR needs a third
  block (section 2) and is checked only by PM-20. An EXPIRE is never
  retried for want of a waiting entry, because the models have as many
  waiting entries as pops.
* The pipeline model's window is never held by ``lcache_order_op_ready``
  (the event buffer room check is absent), so an operation waits for
  reissue only as long as the issue rules make it. Installs need the read
  and write stages idle (decision 4), so an install never frees an MSHR
  between an operation's verdict and the verdict of the operation issued
  right behind it.
* Reset in mid-traffic, and the window's held entries for HARVEST and
  FENCE_CLEAR.

Each instance leaves out the further points listed below.

========================= =====================================================
Instance                  Left out
========================= =====================================================
``utm_message``           back-to-back issue, because only the oldest
                          operation of a block is issued
``utm_message_b2b``       the prefetch and a fourth operation (section 4)
``utm_pipeline``          prefetches, holds and EXPIREs waiting for an MSHR
``utm_pipeline_priority`` a second command, a second prefetch and two holds
                          open at once
``utm_pipeline_holds``    a second command, give-ups and EXPIREs waiting for
                          an MSHR
========================= =====================================================
