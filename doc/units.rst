=====================================
Uglich-TMU Unit Interfaces
=====================================

.. ============================================================================
.. units.rst
.. Nets, rules and pipelines between the units
.. ============================================================================

1 Conventions
=============

Every unit runs on the one clock ``clk`` and the synchronized active-low reset
``rst_n`` that ``utm_top`` derives from its input reset. Every payload type
named below is a packed struct or enum of ``utm_pkg``. Nets between units are
named source, destination and meaning (``lcache_order_result``). A handshake
is a ``valid``/``ready`` pair in which a transfer happens on a clock edge where
both are high, the payload is held stable while ``valid`` is high and
``ready`` is low, and ``valid`` never waits for ``ready``. An interface listed
with ``valid`` only has no back-pressure: its receiver takes one transfer
in every cycle that ``valid`` is high.

The geometry comes from the macros ``UTM_D``, ``UTM_LEVELS``, ``UTM_PORTS``,
``UTM_OWNERS`` and ``UTM_CACHE_BLOCKS``, which every build's file list sets.
``utm_top`` refuses an illegal combination at elaboration.

2 Time base
===========

``utm_root`` owns the 32-bit time base ``now`` and the one-cycle pulse
``tick``. A prescaler value of N advances ``now`` by one every N cycles, and 0
holds it still. ``now`` is a register, and ``tick`` is high in the first cycle
that shows the new value. Every unit that needs time reads these two nets.

The registers set the time base through the nets below.

==================== ========= ============= ======================================
Net                  Direction Type          Meaning
==================== ========= ============= ======================================
csr_root_now_valid   C to R    logic         valid only, one cycle per write
csr_root_now         C to R    logic [31:0]  the value written to NOW
root_csr_idle        R to C    logic         the heap is idle, registered
==================== ========= ============= ======================================

``root_csr_idle`` is high in a cycle when the root register is invalid in that
cycle and in the cycle before, the pop gate holds no entry and no pop is
outstanding. The root of the cycle before is included because a pop can still
be decided from the snapshot of it. The root takes a write in the cycle of the
pulse. ``now`` shows the value from the next cycle on, the count towards the
next tick starts again from zero, and a tick that was due in the cycle of the
pulse is dropped, so ``tick`` stays low. Only a tick step or a write changes
``now``.

The key of a deadline is ``deadline - now`` taken as a signed 32-bit number.
Smaller keys are earlier. ``utm_pkg::key_before`` gives the compare.

3 Command path
==============

3.1 Ingress to window
---------------------

The table below lists the nets between ``utm_ingress`` and ``utm_order``.

======================== ========= ============== ==========================================
Net                      Direction Type           Meaning
======================== ========= ============== ==========================================
ingress_order_cmd        I to O    win_cmd_t      a command that passed every ingress check
ingress_order_cmd_valid  I to O    logic          handshake
order_ingress_cmd_ready  O to I    logic          handshake
order_ingress_cpl        O to I    completion_t   the outcome of one command
order_ingress_cpl_valid  O to I    logic          valid only, one per cycle
======================== ========= ============== ==========================================

Ingress has already computed the deadline (``now`` plus duration), taken the
quota unit of a START and taken a gate entry for a START or RESTART when it
offers a command. ``port`` and ``rob`` name the response slot that the
completion fills. The window returns exactly one completion for every command
it accepts. ``handle`` in a completion is the handle of the timer, which for a
START is the new handle built from the stash slot. Ingress releases the quota
unit itself when a completion reports a successful STOP or a failed START.

The window holds the entries listed below. Commands never take the held
entries, so a window full of commands still admits every EXPIRE, HARVEST and
fence clear that has an entry free.

================ ========================= ======================================
Entries          Number                    Taken by
================ ========================= ======================================
command          WIN_COMMAND (64)          commands, sweep operations (WIN_SWEEP
                                           at most) and a HARVEST that finds its
                                           held entry busy
EXPIRE           WIN_EXPIRE (16)           EXPIREs only
HARVEST          WIN_HARVEST (1)           a HARVEST
FENCE_CLEAR      WIN_FENCE (1)             a fence clear
================ ========================= ======================================

The window chooses the command entry for the next command or sweep
operation, and the one for a HARVEST that finds its held entry busy, a cycle
ahead from registered state. ``order_ingress_cmd_ready`` is therefore decoded
from registers, and an entry that leaves the window can take a new operation
two cycles later.

3.2 Pop gate
------------

The root offers a free gate entry on ``root_ingress_gate_ready`` with its
number on ``root_ingress_gate_id``. Ingress raises ``ingress_root_gate_valid``
with the deadline for a START or RESTART, and the entry is inserted in the
cycle where valid and ready are both high. Ingress places the number taken in
``win_cmd_t.gate_id`` and never passes a START or RESTART to the window
without a gate entry. The deadline offered is ``now`` of the same cycle plus
the duration, so it follows ``now`` while the gate is full, and it is held
from the insertion on. No insert has a fixed deadline outside the gate, and
the root never waits on ingress.

The root decides from a snapshot of the root register, the gate and ``now``,
all taken in one cycle, and compares the snapshot's keys in the next cycle.
An insert accepted in the snapshot cycle is missing from the snapshot's gate,
but its deadline was formed from that ``now`` or a later one. A root that the
snapshot finds due has a deadline at or before that ``now``, so the missing
insert is never earlier than the root, even at a duration of 0. A gate that
lagged the snapshot by one more cycle would break this (Uglich-TMU Design
Review Record, R27).

Every gate entry is retired exactly once, by one of two means. A leaf
operation returns it as a gate marker in its update message, which the root
sees after the message has passed level 1. The window retires it directly on
``order_root_retire`` (valid only) for an insert that never reaches the leaf:
a START that completes FULL, and the older RESTART of a merged pair. The
merged operation carries the younger RESTART's gate entry and deadline, so the
gate holds the deadline that will be written.

3.3 Expiry requests
-------------------

``root_order_expire`` (``expire_req_t``, handshake) asks the window for one
EXPIRE of a block and a deadline. A pop is outstanding from its decision
until its pop marker has reached the root, and markers carry no block, so the
root counts them. Every pop decided from the root register while no pop is
outstanding starts a group, under the pop gate, whatever its deadline, and
the group's deadline T is the root deadline of that decision. A decision is
never filtered. While pops of the group are outstanding, the root asks for
EXPIREs of T for further blocks as they are listed by the group's
enumeration or shown by the root register, without waiting for earlier
markers. At most WIN_EXPIRE (16) pops are outstanding, and a new request can
be raised in the cycle in which the window takes the one before. A pop raised
in the cycle in which the last marker of T arrives still belongs to the
group.

When a group is decided, the root pauses its prefetch walk and enumerates the
group. It reads level 1 and follows every entry whose deadline equals T, with
its valid bit set, down to the last on-chip level, where each such entry names
a block of T. The test is equality, because every entry earlier than T has
already been popped. Each level keeps a queue of 16 rows to read and up to 4
answers in flight or waiting, issues one read per cycle while its level
offers ``root_rd_ready``, and passes one matching entry per cycle to the
level below or to the list. The list holds WIN_EXPIRE blocks. When it is full
the scan of the last level waits, with its answers kept, until raised blocks
leave the list. A level that never offers a read cycle leaves the group's
blocks to rise through the root register, as does a group that ends before
its enumeration does. When the group ends, the enumeration, its queues and
its list are dropped.

A listed block is dropped from the list when the last on-chip level receives
an entry update for it (``lcache_root_upd`` with ``upd`` set and that
``node``) after its row was read. The row answer is checked against the
updates of the two cycles between the read and the answer, and the waiting
answers and the list against every later one. A dropped block that still
shows T rises through the root.

The root keeps a filter of the blocks whose EXPIRE of the current group is
outstanding. A decision loads it with the decided block alone, every further
raise adds its block, and the end of the group empties it. A listed block or
a root register block that is in the filter is not asked for again, and a
decision is never filtered. A block leaves the filter once the pop marker of
its EXPIRE has reached the root. A block that shows T again after its EXPIRE
ran, for example after a RESTART of duration 0 accepted while ``now`` equals
T, is therefore popped again within the same group once the root register
shows it. A block whose EXPIRE
waits, in the window or for an MSHR, before it hides the block shows T at the
root for all of that time and stays in the filter, however many other blocks
the group raises. A block popped twice costs one EXPIRE that finds nothing.

Markers carry no block, so the root takes the block from the pop update
itself. Every EXPIRE sends exactly one message with ``pop`` set into the last
on-chip level (``lcache_root_upd``, with ``upd`` set or not), and the levels
keep the order of their messages. The root queues the ``node`` of every such
message, WIN_EXPIRE deep, and each marker that reaches the root belongs to
the oldest queued block. The table below gives the timing of the filter.

=============================== ================================================
Event                           Effect on the filter
=============================== ================================================
decision (cycle d)              holds only the decided block from d + 1
further raise (cycle r)         holds the raised block from r + 1
marker of block B (cycle m)     no longer holds B from m + 2, the first cycle in
                                which the root compare sees the root after the
                                marker's update
last marker of the group (m)    empty from m + 2
=============================== ================================================

The filter holds WIN_EXPIRE + 1 blocks, one more than the outstanding limit,
because a raise can be accepted in the cycle in which a clear is still
pending.

The window admits each EXPIRE into one
of its WIN_EXPIRE EXPIRE entries, and ``order_root_expire_ready`` is high
exactly while one of them is free. It depends on no command, sweep or leaf
state. When an EXPIRE and a command reach the window in the same cycle, the
EXPIRE is ordered first.

The table below lists the root's nets of the enumeration.

======================== ========= ==============================================
Net                      Type      Meaning
======================== ========= ==============================================
root_level_rd_valid      per level row read request, held until served, or
                                   until the prefetch walk ends
root_level_rd_row        per level row of the read
level_root_rd_ready      per level high in every cycle in which the level can
                                   serve a read (no entry update enters it)
level_root_rd_valid      per level answer of the read served 2 cycles before
level_root_rd_data       per level D entries of the row, with full slots
lcache_root_upd_valid    bit       a message enters the last on-chip level
lcache_root_upd          update_t  the message entering the last on-chip level
======================== ========= ==============================================

An EXPIRE that misses the leaf cache hides its block. When it parks, the
leaf cache sends an update that makes the block's entry at the last on-chip
level not valid, and the next block of T rises to the root within one heap
latency. When it runs, its update carries the block's true minimum with
``upd`` set, even when that equals the stored minimum, together with its pop
marker. A hidden entry therefore exists only while its EXPIRE is parked, and
once the last marker of T has returned every hidden block has its minimum
back.

Events keep their nondecreasing deadline order under this rule. When T is
decided, no live timer and no insert held by the pop gate is earlier than T.
Every insert that takes a gate entry later has a deadline no earlier than
``now`` of that cycle, which has reached T, so every EXPIRE of the group
expires timers of deadline T only, and
events of different blocks with one deadline may leave in any order. A later
deadline is decided only after the last marker of T has returned, and so
after every EXPIRE of T has produced its events. Groups never overlap,
because the next minimum of a hidden block is unknown until its EXPIRE runs
and may lie between T and the next deadline of the root.

3.4 Slot stash
--------------

``alloc_order_stash`` (``stash_slot_t``) is the head of the stash, valid on
``alloc_order_stash_valid``. Its generation has already been bumped. Every
stash entry is marked resident when it is written, and follows the notices of
its block on ``lcache_alloc_line`` after that (eviction clears the mark, an
install or line change sets it). The head is the oldest entry marked
resident, or the oldest entry when none is. A slot whose block has left the
leaf cache is therefore not dropped. It stays RESERVED in its block and in the
stash, is handed out after every resident slot, and becomes resident again
if its block is installed again. The free counts do not change for it, as
for any stash slot (rule O10). The leaf cache must send the install notice of
a block no later than the first result with slots of that block. The window
asserts ``order_alloc_stash_take`` for one cycle to take the head for a START,
only while the head is valid. A START that finds the stash empty waits in the
window, unless ``alloc_order_full`` is high, when it completes FULL. A START
joins its block's order when it takes its slot, not when it enters the
window. An operation that joins the same block in the same cycle may be
ordered on either side of it.

The slots of a result on ``lcache_alloc_harvest``, harvested or handed over,
wait one cycle in a notice stage and enter the stash in the cycle after the
notice, so they can be offered from the second cycle after it. The HARVEST
stops counting as in flight, or the handover credit as out, in the cycle of
the notice, and its slots count as held from the next cycle on, first in the
stage and then in the stash. A line notice of the result's cycle or of the
next one sets the residency of its slots. ``alloc_order_full`` is driven
from registers only and is high exactly while all of the following hold:

- the stash and its notice stage hold no slot,
- the free-count root is zero,
- no HARVEST is requested, in descent or in flight,
- no count change waits in the queue or is being applied to the levels.

A slot therefore never leaves the count of held slots between its result and
its START, and FULL rises at the earliest two cycles after the last result
that brought slots. A fence notice of a block drops its slots from the stash
and from the notice stage, and the slots of a result of that block in the
same cycle. No slot of a block is offered after the cycle of its fence
notice, and FULL may stay low in that cycle for the slots being dropped.

While a FENCE_CLEAR of a block holds the held entry, from the cycle after
the clear enters until its entry is released, the window takes no HARVEST
request of that block. The request waits on ``order_alloc_harvest_ready``,
and the credit requests behind it wait too, until the clear has completed.
The clear frees every RESERVED entry of its block, also the slot of a START
that took it from the stash before the fence notice and is ordered behind
the clear. A HARVEST ordered between the two could reserve that slot again
and hand it to the stash before the START arms it, so that a later START
would be answered with the live timer's handle. No other operation reserves
a slot that a clear has freed: a STOP with handover needs an ARMED entry,
and every ARMED entry of the block after the clear was reserved by a HARVEST
first. A HARVEST in the cycle in which the clear enters is ordered ahead of
the clear and meets the fence at the leaf. The allocator stops counting a
HARVEST as in flight at its block's fence notice. A request that waited when
its block was fenced counts as in flight again when the unfence notice of
the block arrives before it is taken, which the hold makes certain, so its
slots have room in the stash. The rule relies on the fence notice reaching
the allocator before the clear's refill returns. A fence that the clear acts
on reaches the leaf cache at most two cycles after the clear enters (section
8), and its notice follows within a few cycles.

``alloc_order_harvest`` (``harvest_req_t``, handshake) asks for one HARVEST of
a block when ``handover`` is clear. The allocator asks only while its stash has
room for four more slots beyond every HARVEST in flight and every handover
credit out. It harvests a resident line with FREE entries first, once one
read of the line's block in the last count level shows the block neither
fenced nor empty. Otherwise it descends the free-count tree, reading one row
per level and taking the first child with a nonzero count from that level's
pointer. The pointers step as an odometer. The last level's pointer moves
past its pick on every descent. A pointer above moves past its pick only when
every level below it wrapped, either by picking the last child of its row or
by finding nothing at or after its pointer, so successive descents visit
every block before they return to one.

With ``handover`` set, the same handshake passes one handover credit, which
takes no window entry. The window holds up to HANDOVER_MAX (4) credits and is
ready for one while it holds fewer. The allocator keeps at most HANDOVER_MAX
credits out, counted from the request until the leaf cache returns them, and
asks for one only while the stash has room for one slot beyond every HARVEST
in flight and every credit out. Credit requests go ahead of HARVEST requests.

The window attaches a credit to a STOP when it issues it
(``leaf_op_t.handover``), and the leaf cache returns the credit with the
result of that issue. A STOP that is parked or retried therefore waits without
a credit, and takes a new one, if the window holds any, when it is issued
again. A STOP of a fenced block completes ST_FENCED and returns its credit
with no slot. Slots handed over by STOPs feed the stash at the rate at which
STOPs succeed, so that with STOPs as frequent as STARTs the stash stays
filled without a HARVEST.

4 Leaf operations
=================

4.1 Issue and result
--------------------

``order_lcache_op`` (``leaf_op_t``, handshake) issues one operation on one
block. Each cycle the window picks one ready entry into a two-entry issue
buffer, whose head drives ``order_lcache_op``. The oldest ready EXPIRE is
picked when any EXPIRE is ready, and otherwise the oldest ready entry of any
kind. An operation counts as issued from the cycle it enters the buffer. The
window picks while the buffer held fewer than two operations at the start of
the cycle, so ``lcache_order_op_ready`` moves only the buffer, and an
operation picked into an empty buffer is offered in the next cycle.

EXPIREs go first because a command that misses while the command MSHRs are
taken is answered RES_RETRY and is ready again a few cycles later. Picked by
age alone, a few such commands older than an EXPIRE take every issue slot,
and the EXPIRE reaches the leaf cache only once they have drained. With the
EXPIRE first, the group's misses reach the leaf cache together and wait for
MSHRs in parallel (section 4.6). The priority never overrides the rules
below, so an EXPIRE still waits behind older operations of its own block.
Commands cannot be held off for long by it: at most WIN_EXPIRE EXPIREs are
in the window, the root decides no later group until every marker of the
current one has returned (section 3.3), and so every group ends and the
slots between groups go to the other entries by age.

The window keeps these rules for the operations of one block:

* W1. It issues them in window order. It may issue one while older ones are
  issued and have no result yet. It issues none while an older one is not
  yet issued, is parked, waits to be issued again after RES_RETRY or a fill
  notice, or is answered RES_PARKED or RES_RETRY in that cycle.
* W2. It issues an operation answered RES_RETRY again only once no operation
  of its block is issued and without a result, so every operation of the
  block issued after it has returned its result.
* W3. After a fill notice it replays the parked operations in window order,
  with ``replay`` set, before any other operation of that block.

An operation issued while an older one of its block has no result yet is a
follower. A retry record of the leaf cache ends at the first handshake after
its RES_RETRY, so a follower is held back only if it is the first operation
handed over after that answer. The window keeps to two rules for this:

* A follower enters only an empty buffer, or a buffer whose one entry is the
  only operation of its block in flight. At most one follower of a block
  therefore waits in the buffer, always at its head or behind the older
  operation of its own block.
* An EXPIRE or FENCE_CLEAR is never a follower, because the leaf cache may
  hold it back for event room for any number of cycles. It waits for the
  results of the older operations of its block.

A run of operations on one block therefore issues every other cycle, the
leaf cache's own rate, while operations of different blocks issue every
cycle.

A RESTART merges only into an older RESTART that is not yet issued (C8 of the
interface specification), so a RESTART behind an issued one of its handle
becomes its follower and keeps its own result. Stop against expiry and the
order of one handle follow from W1, because every operation on a handle is
an operation on its block.

``lcache_order_result`` (``leaf_result_t``, valid only) returns exactly one
result for every issued operation, in issue order:

=========== =================================================================
Result      Meaning
=========== =================================================================
RES_DONE    executed; ``status`` holds the leaf status (ST_OK, ST_STALE,
            ST_NOT_OWNER, ST_FENCED) for a STOP or RESTART
RES_PARKED  missed; held by an MSHR of the block, open or awaited, until a
            fill notice
RES_RETRY   not executed and nothing held; the window issues it again
=========== =================================================================

Block b is cached in set b mod CACHE_SETS, in any of its 4 ways.

Sixteen MSHRs serve misses. A command, HARVEST, SWEEP, REBUILD or fence clear
opens one only while fewer than 14 are open for these operations, and an
EXPIRE or a prefetch may take any free one. With 14 command misses and two
EXPIRE or prefetch misses open, a further command miss is answered
RES_RETRY.

An EXPIRE that misses while no MSHR is free is answered RES_PARKED and waits
in the leaf cache for the next MSHR that frees. The leaf cache holds
WIN_EXPIRE waiting entries, one for every EXPIRE entry of the window, so an
EXPIRE is never retried for want of an MSHR. While any EXPIRE waits:

* no other miss opens an MSHR, so a command, HARVEST, SWEEP, REBUILD or fence
  clear that would open one is answered RES_RETRY, and a further EXPIRE miss
  waits too,
* each MSHR that frees is given at once to the waiting EXPIRE in the lowest
  waiting entry, whose read then follows any writeback of its block (O4),
* held prefetch fills give up MSHRs for it, one for each waiting EXPIRE,
  and no prefetch is taken (section 4.6).

An operation of a block whose EXPIRE waits merges into the waiting entry and
is answered RES_PARKED, as on an open MSHR, and the fill notice follows the
install as usual. The EXPIRE is parked rather than retried, so the MSHR
kept for it never waits on its reissue, whatever the window issues in the
meantime. Every EXPIRE in flight belongs to the current group, so the group's
misses take MSHRs ahead of commands and wait in parallel. Waiting entries are
cleared by reset and leave only by taking an MSHR.

Fills whose reads wait are sent on the read address channel in a fixed
order. EXPIRE fills go first, then all others (commands, HARVEST, SWEEP,
REBUILD, fence clear and prefetch), and within each class the fill whose
MSHR opened first. A fill that waited for a writeback (O4) keeps the place
of its open. A fill that an EXPIRE joins while its read still waits is an
EXPIRE fill from the cycle after the join. A request already presented on
the channel is held until it is accepted, so a fill that becomes ready can
still wait for that one request. When memory accepts fewer reads than are
waiting, a fill therefore waits only for that request, for fills opened
before it and, unless it is an EXPIRE fill, for EXPIRE fills. Reset clears
the order with the MSHRs.

The leaf cache takes an item every other cycle, and operations of one block
may follow each other in consecutive slots. An operation reads its row in s0
and writes it in s3, and the row written by the operation in the slot ahead
is forwarded into s1, so each operation sees the entries, and with them the
free mask, that its predecessor wrote. The dirty bits, the stored minimum
and the allocator's line notices are updated as operations leave the
pipeline, in issue order. Updates of one block therefore leave in window
order, one for each change of its minimum.

An operation is answered RES_RETRY in three cases: it misses and no MSHR may
be opened for it, it reaches a line that still waits for parked replays and
is not itself a replay, or it is shadowed by a retry record. A fence clear
that meets a failed writeback of its block is also retried, until the LOST
events of that writeback have been taken, and so is a START of a fenced
block while no writeback entry is free (section 8). Every RES_RETRY that a record did
not give leaves a record of its block and window entry.
The record shadows every later operation of the block that is not a replay
and not the retried operation itself. It ends once it has been checked
against the first operation taken in a handshake after the cycle in which
its RES_RETRY result was sent, because that operation may have entered the
issue register before the window saw the retry. A RES_RETRY given by a
record leaves no record, so a younger operation never shadows the reissue of
the older one it was retried behind.

An operation that arrives behind an older operation of its block that is
parked on an MSHR, or whose line waits for parked replays, never completes
ahead of it. It merges into the MSHR and is answered RES_PARKED, or is
answered RES_RETRY on the pinned line. This also holds for an operation of a
fenced block and for a fence clear that finds no fence, which otherwise
complete at once.

Installs follow three rules, which the Uglich-TMU Protocol Models showed to
be needed. An install counts the operation
in the tag stage as in flight and waits while that operation is on the filled
block or on the victim's block. An install takes the data RAM ahead of new
operations, so a stream of retried operations can never starve it. A replay
gives up one pin of its line at its tag-stage verdict. Operations of a fenced
block may complete FENCED in any order among themselves, because none of them
touches the block's data.

The leaf cache holds ``lcache_order_op_ready`` low while the operation offered
is an EXPIRE or FENCE_CLEAR and ``evq_lcache_room`` is low or the block
emitter is busy. The emitter is busy from the acceptance of an EXPIRE or
FENCE_CLEAR, or the start of a failed writeback's LOST delivery, until that
item's last event has left or it leaves the pipeline without events. An
EXPIRE or FENCE_CLEAR that is not executed at its tag-stage verdict (it
parks, is retried or completes without touching the block) frees the
emitter at that verdict, so the operation offered behind it can be taken in
the next slot and a parked EXPIRE never holds back the EXPIRE behind it.
The window keeps offering the same operation, as the handshake requires, so
every operation behind it waits until the event buffer drains.

``lcache_order_fill`` (``fill_notice_t``, valid only) names a block whose fill
has been installed, after the last RES_PARKED of that block has been sent. A
fill that parked nothing (a prefetch) sends no notice. The
window then reissues every parked operation of the block in window order, with
``replay`` set, before any other operation of that block. The installed line
is pinned against eviction until as many replays as it parked have executed.
The line that most recently lost its last pin is kept for 16 more cycles, so
that the operations queued behind the replays in the window, an EXPIRE among
them, reach it before an install can take it.

4.2 Leaf statuses
-----------------

A STOP or RESTART is checked in this order: the slot must be ARMED with the
handle's generation (else ST_STALE), then the owner must match (else
ST_NOT_OWNER). A successful STOP frees the slot. A successful RESTART writes
the new deadline and keeps the tag. A START operation writes an ARMED entry
(deadline, owner, tag, new generation) into its RESERVED slot and returns no
status to software, because its response was sent at window entry. An EXPIRE
turns every ARMED entry of its block whose deadline equals its deadline into an
EXPIRED event, in slot order, and frees those slots. A HARVEST turns up to four
FREE or never-written entries into RESERVED, searching from a pseudo-random
offset.

A successful STOP with ``handover`` set reserves one slot of its block instead
of freeing its own. The search runs as for a HARVEST of one slot, from a
pseudo-random offset, with the STOP's own entry counted as FREE. The entry
found first becomes RESERVED and, if it is not the STOP's own, the STOP's entry
becomes FREE. Slot reuse therefore spreads over the block as it does through
HARVEST, so a churn of STARTs and STOPs does not cycle one slot's 12-bit
generation faster than harvests would. The block's FREE count does not change,
so no count change or line notice is sent.

4.3 Heap updates
----------------

An update message (``update_t``) travels from the leaf cache to the last
on-chip level and on towards the root, on nets that carry ``valid`` only. No
level stalls the one below it.

================= ===========================================================
Field             Meaning
================= ===========================================================
upd               ``node`` at the receiving level has the new minimum ``min``
node              entry index at the receiving level, right-aligned
min               valid, deadline and full leaf slot of the new minimum
pop               the pop marker of an EXPIRE
gate, gate_id     the gate marker of a START or RESTART
================= ===========================================================

The leaf cache reduces the block minimum over its ARMED entries after every
write and sends an update with ``upd`` set only when the result differs from
the line's stored minimum. On a fill the computed minimum becomes the stored
one and nothing is sent, because every change to a block passes through the
cache. An executed EXPIRE and a REBUILD send the minimum with ``upd`` set even
when it is unchanged. An EXPIRE that completes FENCED is not executed. It
sends its pop marker alone with ``upd`` low and leaves the block's entry
invalid, also when it parked and hid the block before its fill failed. Every executed EXPIRE returns one pop marker, and every
executed START or RESTART returns one gate marker, whatever its status.
Markers ride in the message of the same operation's update, or alone with
``upd`` low.

An EXPIRE answered RES_PARKED hides its block. Its result is accompanied by a
message with ``upd`` set, ``min.valid`` clear and no marker, sent in the
order of the block's messages, so that the next block of the same deadline
can reach the root while the fill is outstanding. Older operations parked on
the same MSHR may send updates of their own before the EXPIRE runs. Every
way a parked EXPIRE can end leaves the level entry equal to the block
minimum, as the table below shows.

======================== ====================================================
Ending                   Message that restores the entry
======================== ====================================================
Fill installed           The replayed EXPIRE's own update, with the true
                         minimum and ``upd`` set. It follows the updates of
                         older operations parked on the same MSHR.
Fill failed              The invalidation of the newly fenced block. The
                         replay completes FENCED and sends its pop marker
                         alone, and a fenced block's entry stays invalid.
Writeback of the block   The invalidation sent when the LOST events of the
failed                   failed writeback are taken. The fill is dropped
                         without a read and the replay completes FENCED.
Fence clear              The cleared block holds no ARMED entry, so the
                         entry left invalid by the fence is already right.
                         An EXPIRE parked behind a fence clear replays after
                         it and sends the (invalid) minimum.
Owner flush              A SWEEP of the block runs after the parked EXPIRE in
                         window order, and its update follows the EXPIRE's.
Reset                    The initialization walk clears every level row and
                         every tag.
======================== ====================================================

A level applies messages in arrival order. It forwards a message when the row
minimum (valid, deadline or slot) changed or when the message holds a marker,
with ``node`` shifted right by log2 D. The message that hides a block and
the one that restores it are ordinary updates to a level, so a hidden entry
loses every compare until it is restored. Level 1 forwards to the root, which
takes ``min`` as the new root register. Every level has the same fixed latency of
ceil(log2 D / 2) + 3 cycles from its input to its output (5 cycles at D = 8,
6 at D = 32), and the root issues the next EXPIRE 3 cycles after a pop marker
arrives, so the heap's share of the pop loop is 18 cycles at D = 8 with
LEVELS = 4 and 21 at the default build.

The pop loop runs from one pop decision of the root to the next. On a leaf
cache hit it takes 30 cycles at the measurement build (D = 8, LEVELS = 4,
measured by ``make test-top-measure-pop-loop`` at seed 1), made up as the
table below shows. The window and leaf cache shares assume
that the EXPIRE finds the window's held entry free, the leaf cache slot not
taken by an install and the event buffer with room. A miss adds the fill,
about 200 cycles of read latency and the install, so a missed pop takes
about 190 to 240 cycles.

============================================ ======= ===========================
Step                                          Cycles  Set by
============================================ ======= ===========================
decision to window handshake                  1       root request register
window handshake to leaf cache handshake      3       window issue
leaf cache handshake to last level input      9       leaf cache stages, minimum
                                                      reduction and compare
each on-chip level                            5       ceil(log2 D / 2) + 3
marker at the root to the next decision       2       root snapshot and compare
============================================ ======= ===========================

The hiding update of a missed EXPIRE shares the window and level steps of
the pop loop. The loop from a decision to its hiding update at the root was
not measured on its own.

A level serves root row reads (section 4.6) only in cycles in which no entry
update enters it, so an update always has the read port and a level takes
one message in every cycle whatever the reads. A served read returns the row
with every update still in the level's pipeline applied. It takes the merged
entries of the youngest such update of the same row, as an update would.

4.4 Allocator notices
---------------------

The leaf cache tells the allocator of every leaf result that matters to it, on
nets that carry ``valid`` only.

==================== ================ =========================================
Net                  Type             Sent
==================== ================ =========================================
lcache_alloc_harvest harvest_rsp_t    after every HARVEST that executed or
                                      met a fence, with the slots it reserved
                                      (none when fenced) and their
                                      generations, and with ``handover`` set
                                      after every result of a STOP with
                                      ``handover`` set, with one slot only
                                      when it executed with ST_OK
lcache_alloc_count   count_delta_t    when an operation changes the block's
                                      FREE count (HARVEST, STOP without
                                      handover, EXPIRE, SWEEP)
lcache_alloc_line    line_notice_t    on install, eviction and every change of
                                      a resident line's FREE count
==================== ================ =========================================

Count and fence notices leave with the items of stage s3, which enter the
pipeline every other cycle. At most one of the two is therefore sent in a
cycle, and neither in the cycle after, so the allocator's change queue holds
at most one change. A count notice always comes with the notice of its line,
which shows the block resident with its new FREE count, and a block is fenced
only while no line holds it. With the leaf region zeroed before ENABLE, a
line that the allocator holds resident with FREE entries is then always of an
open block with a nonzero count in its tree. The allocator then asks for a
harvest within 2 x LEVELS + 4 cycles of idling with free slots and an empty
stash, and the proof of that bound assumes both rules.

4.5 Events
----------

``lcache_evq_event`` (``event_t``, handshake) carries events in the order they
were produced. ``evq_lcache_room`` is high while the event buffer can take D
more events than it has been sent, and an EXPIRE executes only while it is
high.

4.6 Prefetch
------------

``root_lcache_prefetch_block`` (handshake) asks for a fill of a block with no
operation, and ``root_lcache_prefetch_deadline`` gives the deadline the block
was listed for. The leaf cache takes it only while no EXPIRE waits for an MSHR and
a free MSHR (held or shared) can hold it, or when the block is resident or
already being filled, and drops it otherwise. The root offers each level a
row read (``root_level_rd_valid``, ``root_level_rd_row``), and the level
raises ``level_root_rd_ready`` in every cycle in which no entry update enters
it. A read is served in a cycle in which both are high, and is answered 2
cycles later on ``level_root_rd_valid`` with the row's D entries, their full
slots and every update of the row still in the pipeline applied.

Between groups, and during a group once its enumeration has ended, the root
walks the levels to prefetch the blocks of the next deadline. A walk first
reads the row of level 1 and takes T', the earliest deadline among its valid
entries other than T, the deadline of the last group decided (any deadline
before the first group after reset). It goes on only when T' is due or the
tick at which ``now`` reaches T' begins within PREFETCH_LEAD cycles, which
means k x N - c <= PREFETCH_LEAD, where k is the key of T', N the prescaler
and c the cycles counted since the last tick. The key and c are taken in one
cycle. With N = 0 only a due T' is fetched. A walk that does not go on reads
level 1 again, so a tick, a new T' or a write of PREFETCH_LEAD takes effect
at the next read.

The walk then descends by the equality test of the enumeration (section
3.3). It follows every entry of T' and, above the last on-chip level, every
entry of T as well, because the group's hiding and pop updates reach level 1
only a heap latency after the group is listed, and a block of T' can lie
under an entry that still shows T. It lists only last-level entries of T'.
The test is equality, so a tick during the descent changes nothing that it
lists. The read of level 1 and the rows of the descent are asked for one per
cycle on each level, and a read is held until the level serves it, on the
cycles in which the level raises ``level_root_rd_ready`` and the enumeration
does not read it. A walk ends when its descent has no row left to read or
scan, and the next walk starts at once.

The listed blocks are kept in a list of WIN_EXPIRE (16) blocks for T'. A
block already in the list is not listed again, a walk that finds a further
block with the list full ends there, and the list starts empty when a walk
takes a T' other than its own. At most 16 blocks are therefore asked for
per deadline, each once. Listed blocks are sent in list order on the
prefetch nets below. The group nets are registers of the root.
``root_lcache_group_valid`` is high from the cycle after a group is decided
through the cycle in which its last pop marker returns, and
``root_lcache_group_deadline`` holds the group's deadline T meanwhile. The
deadline changes only in the cycle in which the valid bit rises.

============================== ========= =====================================
Net                            Type      Meaning
============================== ========= =====================================
root_lcache_prefetch_valid     bit       a prefetch is offered
lcache_root_prefetch_ready     bit       the leaf cache takes it
root_lcache_prefetch_block     block     the block to fetch
root_lcache_prefetch_deadline  32 bits   T', the deadline the block was listed
                                         for
root_lcache_group_valid        bit       a decided group is outstanding
root_lcache_group_deadline     32 bits   T, the deadline of that group
============================== ========= =====================================

A request that the leaf cache has not taken keeps its block and deadline
until it is taken, while the walk goes on and lists behind it, so a refused
prefetch never holds the walk. A group decision stops a walk at once. Its
reads in flight are ignored, and the next walk starts from level 1 once the
enumeration has ended. The list and a request waiting for the leaf cache are
kept.

A prefetched fill that no operation has joined by the time its data has
arrived is held in its MSHR, without taking a way, in any MSHR that is free.
The MSHR keeps the listed deadline, and a prefetch of a block whose fill is
open or held replaces it. An operation of the block that merges into a held
MSHR joins it and releases it to the normal install, so its EXPIRE parks for
the few cycles of the install instead of the memory latency. Prefetch MSHRs
never count against the 14 of commands.

A hold belongs to the decided group while ``root_lcache_group_valid`` is
high and its listed deadline equals ``root_lcache_group_deadline``. A hold
listed for a later deadline is not of the group even when that deadline is
already due, because its own group cannot be decided before the present one
ends. The leaf cache compares each listed deadline with the group deadline
in a registered stage, and no hold gives up in the first cycle of a group,
so the rule holds in every cycle. A hold ends exactly once, in one of three
ways:

* a join by an operation of its block,
* a give-up, which installs the fill without protection, or drops it with no
  install and no notice when its set has no way to take it,
* the epoch rule, which drops a hold at the second 1,024-cycle epoch
  boundary after ``now`` has come within one tick of its listed deadline
  (after more than 1,024 and at most 2,048 cycles), with no install and no
  notice, whether or not it is of the decided group.

Held fills give up MSHRs one at a time. One gives up for each EXPIRE that
waits for an MSHR (section 4.1), and one for an operation other than an
EXPIRE that finds no MSHR free while commands hold fewer than 14, so such an
operation takes only a shared MSHR. MSHRs already given up and not yet free
count against both. A hold of the decided group never gives up. Among the
others, the one listed for the latest deadline gives up first, with the
lower MSHR number first on equal deadlines. The choice is made over
registered keys and can lag the MSHR table by three cycles. A prefetch
whose data has not yet arrived can be chosen too. It is then marked, and
once its data has arrived it is dropped, with no install and no notice,
when it reaches the install stage. An operation that joins it before the
drop is staged, whether before, with or after the last beat, keeps the fill,
which is then installed like any other, so an EXPIRE that has joined a fill
never reads its block again. The MSHR frees only at the drop or the install,
because the MSHR number is the read ID and a new read under that ID would
receive the old data. A hold that gave up and is joined before its install
likewise waits for a way like any other fill and is not dropped. When a
join and a give-up meet on one hold in the same cycle, the join wins and
the next candidate gives up in a later cycle.

A prefetch of a block already on chip protects its line. A prefetched line
stays protected until an EXPIRE executes on it or another operation changes
the line's minimum, unless the new minimum is already due (not later than
``now``), because such a block is certain to be expired again soon. A line
whose EXPIRE never comes is released at the third 1,024-cycle epoch boundary
after it was protected (after more than 2,048 and at most 3,072 cycles). A
prefetch that hits a protected line renews it, and at most two lines of a
set are protected at once. While an EXPIRE is offered on
``order_lcache_op``, for example while it waits for event room, its line is
not chosen as a victim. A prefetch of a fenced block is dropped, and a
prefetch waiting behind a writeback of its block that fails is dropped with
no read.

5 Memory master
===============

Each client drives its own address and write-data handshakes with
``axi_addr_t`` and ``axi_wbeat_t``. The leaf cache reads one block in one burst
with ``id`` equal to its MSHR number, and writes back one block in one burst
with ``id`` equal to its writeback entry. The event queue writes events with
``WID_EVENT`` and producer indices with ``WID_PROD``. The master sends the
write-data beats of each client in the order of its addresses, takes every read
beat and write response at once, and returns them on the valid-only nets
``axim_lcache_r``, ``axim_lcache_b`` and ``axim_evq_b``, routed by ID.

Responses of one ID return in issue order, so the event queue matches each
response to the oldest write of its ID. It keeps up to 32 event writes in
flip-flops and up to OWNERS producer-index writes (owner, count, value and
address) in a RAM behind ``utm_ram_1r1w``. That RAM reads its queue head
again in every cycle, so a response can be taken in any cycle after the
cycle of its write.

6 Registers to units
====================

``utm_csr`` drives ``global_cfg_t`` and an ``owner_cfg_t`` per owner as plain
registers. Consumer-index writes reach the event queue on ``csr_evq_cons``
(handshake), which raises ``evq_csr_cons_refused`` with ready when the index
lies beyond the producer index. ``csr_evq_ring_reset`` pulses for one cycle,
per owner and together with the new register values, on every accepted write
of RING_BASE, RING_SIZE or PROD_ADDR, and the event queue then resets that
owner's indices and interrupt. A write of NOW is accepted when ENABLE is clear
and ``root_csr_idle`` is high in the cycle in which the write is decided, and
``csr_root_now_valid`` follows one cycle later, together with the write
response. No insert can enter the gate in between, because ENABLE keeps new
commands out and ``ingress_csr_idle`` (section 9) is high only while no
command is between its acceptance and its response. No pop can be decided in
between either, because that needs a root that was valid in the cycle
before. The event queue shows each
ring's indices on ``evq_csr_ring`` and ingress shows each owner's quota count
on ``ingress_csr_count``.

7 Initialization
================

Each level and the allocator run their own walk after reset (rows cleared,
free counts full) and raise ``init_done`` when it ends. The leaf cache keeps
its tags in reset flops and clears its fence bits in words of 64 blocks, or
of BLOCKS / 2 blocks below 128 blocks, one word per cycle, and raises
``init_done`` when that walk ends. Until then it takes
no operation and no prefetch, and issues no read. ``utm_top`` gives the AND of the three to ingress and the registers.

8 Errors and fences
===================

A memory error reaches its client on the nets of section 5 with its response
code, so the leaf cache sees fill and writeback errors and the event queue
sees event and producer-index write errors. Each client reports every error
response to the registers, and the leaf cache reports fences to the
allocator. The nets below carry ``valid`` only.

===================== ============== ============================================
Net                   Type           Sent
===================== ============== ============================================
lcache_csr_err        err_report_t   once for every fill or writeback error
                                     response (kinds 1 and 2)
evq_csr_err           err_report_t   once for every event or producer-index
                                     write error response (kinds 3 and 4)
lcache_alloc_fence    fence_notice_t when a block is fenced (``fenced`` set), and
                                     when a fence clear unfences it, with the
                                     block's FREE count after the clear
evq_csr_ring_fail     OWNERS bits    one cycle per owner whose ring has just
                                     failed; the registers clear its enable
===================== ============== ============================================

The registers can take one report from each source in one cycle. The leaf
cache keeps one fence bit per block, read in its tag stage, so an operation
of a fenced block completes RES_DONE with ST_FENCED (STOP, RESTART) or no
effect (HARVEST, SWEEP, REBUILD) without a fill, and a START is delivered as
a LOST event. On ``lcache_alloc_fence`` with ``fenced`` set, the allocator
sets the block's count to zero through the tree and drops every stash slot
of the block, whether harvested or handed over by a STOP, also one that
arrives on ``lcache_alloc_harvest`` in the same cycle or waits in the notice
stage (section 3.4). With ``fenced`` clear,
it sets the count to ``free_count``. A fence clear turns the RESERVED entries
of dropped slots FREE again.

Every operation of a fenced block completes RES_DONE with ST_FENCED, and
the window reads that status only for STOP, RESTART and the sweep. An EXPIRE
of a fenced block writes no event and still returns its pop marker, and a
HARVEST reserves nothing. A failed writeback fences its block and sends the
same invalidating update as a failed fill, so the root never pops a due
entry of a fenced block. Lost STARTs wait in a queue of four, and the leaf
cache holds ``lcache_order_op_ready`` low for a START while that queue and
the pipeline could hold four, so a START that meets a fence is never
retried for room in that queue. A FENCE_CLEAR is answered RES_RETRY while a failed writeback of its
block still waits to deliver its LOST events. The install of a fence clear's
fill reports a FREE count of zero on ``lcache_alloc_line``, and the unfence
notice then sets the count.

A START of a fenced block writes its entry to memory, RESERVED with the
START's generation, through a writeback entry whose dirty mask holds that
entry alone, so the burst carries the 8 byte strobes of one entry. The START
is answered RES_RETRY while no writeback entry is free, which waits only on
write responses. A block can therefore have several writeback entries open,
and a miss waits for the write response of every entry of its block that was
open when the miss opened (C4 of the interface specification). The refill of
a fence clear therefore reads every generation that LOST STARTs wrote. The
first of those writes to fail drops the miss as a failed writeback does. A
failed entry of a LOST START holds no ARMED entry and delivers no event, but
it logs the error, sends the fence notice and invalidates the block's
last-level entry, all of which the fence has already done. The entry may
then keep the generation before the LOST one. The refill of a fence clear
cannot tell a block that software zeroed from one it did not, so the clear
does not check it, and software must zero the block before the clear, as the
interface specification requires (section 12.1).

A START that executes on its line and finds its entry FREE or never written,
because a fence clear ordered ahead of it freed the entry, is delivered as a
LOST event as well. It writes its generation into the entry and leaves it
FREE, and the entry is marked dirty, so neither the FREE count nor the line
notices change. The HARVEST hold of section 3.4 keeps the freed entry FREE
until such a START has run.

A write of FENCE_CLEAR reaches the window on ``csr_order_fence``
(``fence_clear_t``, handshake ``csr_order_fence_valid`` and
``order_csr_fence_ready``), and the write response follows the handshake. The
window places it in its held FENCE_CLEAR entry and issues it as
``OP_FENCE_CLEAR`` in the order of its block. The leaf cache fills the block
even though it is fenced, delivers LOST events under the same event-buffer
rule as an EXPIRE, writes the cleared block into its line and sends the
unfence notice. A FENCE_CLEAR of a block without a fence completes at once.
The specification judges a fence against the clear when the clear's write
is answered, and the fence takes effect at its error response. The leaf
cache therefore observes the handshake on ``csr_order_fence`` and judges
every fill or writeback error response of the clear's block as it arrives,
whether or not its fence bit is set yet. An error response that reaches the
leaf cache three or more cycles after the handshake voids the clear, so its
fence survives. An earlier one is cleared. Both error paths take two cycles
from the memory port to this judgement, and the write response leaves the
registers one cycle after the handshake, so the three cycles must change
with those registers. Only the first error beat of a fill counts.

A fence clear that parked on a fill opened by another operation (a prefetch,
because the window issues nothing behind a parked operation) refills the
block itself when that fill fails. Its replay is answered RES_PARKED on the
new miss, and only a failure of its own refill completes it with ST_FENCED
and the fence in place. While a failed writeback of its block still holds
LOST events, a fence clear is answered RES_RETRY, replay or not. These are
the only cases in which a replay is not answered RES_DONE.

9 Counters
==========

Each counter source sends at most one report a cycle, on nets that carry
``valid`` only.

===================== ============== ============================================
Net                   Type           Sent
===================== ============== ============================================
ingress_csr_stat      cmd_stat_t     on a completion of a START or STOP with
                                     status OK
evq_csr_stat          event_stat_t   on an OKAY response of an EXPIRED event
                                     write, and when events are discarded by a
                                     failed ring (their number in
                                     ``discarded``)
ingress_csr_idle      logic          level, registered: no command is between
                                     its acceptance and its response
===================== ============== ============================================

The registers keep the low 8 bits of START_COUNT, STOP_COUNT and
EXPIRE_COUNT in flip-flops and the high 24 bits of all three in one RAM
behind ``utm_ram_1r1w``, with one row per owner. A wrap of the low bits sets
a carry, and each carry is added to the RAM by a read-modify-write that has
the RAM read in a stage of its own, with back-to-back writes of one row
forwarded. A register read goes ahead of the carries. A carry waits for at
most 2 x OWNERS + 8 cycles, fewer than the 256 reports that the next wrap of
the same counter needs, so no carry is lost. ERROR_COUNT adds whole batches
of discarded events and stays in flip-flops (2,048 bits at 64 owners).

The registers accept a write of NOW only while ``root_csr_idle`` and
``ingress_csr_idle`` are both high.

10 Sweep
========

``utm_sweep`` runs the flush and rebuild walks. Its nets are listed below.

===================== ======================= ========= =====================================
Net                   Type                    Kind      Meaning
===================== ======================= ========= =====================================
csr_sweep_start       sweep_ctrl_t            valid     an accepted SWEEP_CTRL write; the
                                                        registers check every refusal rule
                                                        with ``sweep_csr_status.busy``
sweep_csr_status      sweep_status_t          level     SWEEP_STATUS
ingress_sweep_busy    OWNERS bits             level     the owner has a command between its
                                                        acceptance and its response
sweep_alloc_rd_row    ROW_BITS_LEAF bits      handshake read of the FREE counts of D blocks
                                                        (``sweep_alloc_rd_valid``,
                                                        ``alloc_sweep_rd_ready``)
alloc_sweep_rd_used   D bits                  valid     answer in order of the reads
                                                        (``alloc_sweep_rd_valid``): bit i set
                                                        when block row x D + i has fewer than
                                                        D FREE entries
sweep_order_op        sweep_op_t              handshake one OP_SWEEP or OP_REBUILD
                                                        (``sweep_order_op_valid``,
                                                        ``order_sweep_op_ready``)
order_sweep_done      sweep_done_t            valid     one per sweep operation, in any order
sweep_ingress_release quota_release_t         valid     quota of the ARMED entries freed
sweep_evq_flush       OWNER_BITS bits         handshake drain of the owner's events
                                                        (``sweep_evq_flush_valid``,
                                                        ``evq_sweep_flush_ready``)
evq_sweep_flush_done  logic                   valid     the drain has ended, the ring
                                                        indices are 0 and the release of the
                                                        unconsumed events has been sent
===================== ======================= ========= =====================================

The window holds at most WIN_SWEEP sweep operations and takes none into the
held EXPIRE, HARVEST or FENCE_CLEAR entries. It completes a sweep operation
with the leaf result's ``freed`` and ``fenced`` (status ST_FENCED), which the
leaf cache sets for an OP_SWEEP that turned ARMED entries of the owner FREE.
Such an operation also sends its FREE count change to the allocator and its
minimum up the levels as any write does. An OP_REBUILD sends an update of the
block's minimum with ``upd`` set even when it is unchanged.

A flush waits until ``ingress_sweep_busy`` of its owner is low, walks the
blocks whose ``alloc_sweep_rd_used`` bit is set, waits for the last
``order_sweep_done``, asks the event queue to drain the owner, and after
``evq_sweep_flush_done`` reads the owner's count from ``ingress_csr_count``
two cycles later into ``sweep_csr_status.fenced``. Ingress takes quota
releases from the event queue and from the sweep in the same cycle.
