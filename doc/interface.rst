=====================================
Uglich-TMU Interface Specification
=====================================

.. ============================================================================
.. interface.rst
.. Ports, formats, registers and rules of utm_top
.. ============================================================================

1 Overview
==========

Uglich-TMU is a hardware timer manager. It holds up to D^LEVELS timers with
exact 32-bit deadlines in ticks and writes an event to an owner's ring in
memory when a timer expires. Software starts, stops and restarts timers by
commands on up to eight AXI4-Stream ports, and every command is answered on
the paired response stream. Timers are sorted in a D-ary heap of minima. The
upper levels are on chip and the leaf level, which holds the timers
themselves, is a region of memory reached through an AXI4 master and a leaf
cache. A timer is named by a handle that contains the address of its leaf
slot, so a stop or restart goes straight to its slot. Registers are reached
through an AXI4-Lite slave.

One clock ``clk`` and one active-low asynchronous reset ``rst_n`` serve the
whole block. The block is built for 384 MHz in ASAP7.

1.1 Block parameters
--------------------

The geometry is fixed when the block is built, by the macros ``UTM_D``,
``UTM_LEVELS``, ``UTM_PORTS``, ``UTM_OWNERS`` and ``UTM_CACHE_BLOCKS``. The
legal values are listed below. A build with an illegal combination fails at
elaboration.

============== ========================================== ======= ===========
Parameter      Legal values                               Default Measurement
============== ========================================== ======= ===========
D              4, 8, 16, 32 or 64                         32      8
LEVELS         2 to 4, with D^(LEVELS-1) at most 65,536    4       4
PORTS          1 to 8                                     8       8
OWNERS         1 to 64                                    64      64
CACHE_BLOCKS   4 to 64, a multiple of 4                   64      4
============== ========================================== ======= ===========

The following values are derived from the geometry.

============== ================================ ==============================
Value          Definition                       Default build
============== ================================ ==============================
SLOT_BITS      LEVELS x log2 D (at most 20)     20
SLOTS          D^LEVELS                         1,048,576
BLOCKS         D^(LEVELS-1), leaf blocks        32,768
BLOCK_BITS     (LEVELS-1) x log2 D (at most 16) 15
BLOCK_BYTES    8 x D                            256
LEAF_BYTES     BLOCKS x BLOCK_BYTES             8 MiB
============== ================================ ==============================

2 Ports
=======

Every port is synchronous to ``clk``. The ports of ``utm_top`` are listed
below. Vectors indexed by port or owner carry port p or owner o in element p
or bit o.

================== ====== ================== ====================================
Port               Dir    Width              Function
================== ====== ================== ====================================
clk                in     1                  clock
rst_n              in     1                  asynchronous reset, active low
s_cmd_tvalid       in     PORTS              command stream valid
s_cmd_tready       out    PORTS              command stream ready
s_cmd_tdata        in     PORTS x 128        command beat (section 3.1)
m_rsp_tvalid       out    PORTS              response stream valid
m_rsp_tready       in     PORTS              response stream ready
m_rsp_tdata        out    PORTS x 64         response beat (section 3.2)
m_axi_aw*          out    id 5, addr 40      memory write address, INCR bursts
m_axi_w*           out    data 512           memory write data with strobes
m_axi_b*           in     id 5               memory write response
m_axi_ar*          out    id 5, addr 40      memory read address, INCR bursts
m_axi_r*           in     id 5, data 512     memory read data
s_axil_aw*, w*, b* in/out addr 16, data 32   register writes
s_axil_ar*, r*     in/out addr 16, data 32   register reads
irq_event          out    OWNERS             per-owner event interrupt, level
irq_error          out    1                  memory error interrupt, level
================== ====== ================== ====================================

The streams and both AXI interfaces follow the AMBA handshake rules. A
command is accepted in the cycle where ``s_cmd_tvalid`` and ``s_cmd_tready``
are both high. The AXI4 master has no lock, cache, protection, QoS or user
signals, always drives ``awburst`` and ``arburst`` as INCR, and keeps
``bready`` and ``rready`` high from the end of reset (section 10) on, so it
never stalls a read data beat or a write response. It uses read and write IDs
freely and accepts responses of different IDs in any order.

3 Formats
=========

Every format is fixed at every geometry. Words are 32 bits and little-endian,
so word n of a beat occupies bits [32n+31:32n].

3.1 Command beat
----------------

A command beat has 128 bits in four words.

====== ========= ========== ===================================================
Word   Bits      Field      Meaning
====== ========= ========== ===================================================
0      [7:0]     opcode     START 0x01, STOP 0x02, RESTART 0x03
0      [15:8]    owner      owner number
0      [31:16]   cookie     returned unchanged in the response
1      [31:20]   generation handle generation (STOP, RESTART)
1      [19:0]    slot       handle slot (STOP, RESTART)
2      [31:0]    duration   ticks from ``now`` to the deadline (section 4.1)
3      [11:0]    tag        user tag stored with the timer (START)
3      [31:12]   reserved   ignored
====== ========= ========== ===================================================

The handle field of a START and the tag field of a RESTART are ignored.
Duration 0 is legal and makes the timer due at once.

3.2 Response beat
-----------------

A response beat has 64 bits.

========= ========== ==========================================================
Bits      Field      Meaning
========= ========== ==========================================================
[7:0]     status     section 3.3
[15:8]    reserved   zero
[31:16]   cookie     the command's cookie
[63:32]   handle     START: the new handle, or 0 when the START failed.
                     Any other opcode: the command's handle, unchanged
========= ========== ==========================================================

3.3 Statuses
------------

Every command gets exactly one response with one of the statuses below. A
command that fails leaves every timer, quota count and ring unchanged, with
the single exception of FULL, which returns the START's quota unit.

====== ============ ===========================================================
Code   Name         Meaning
====== ============ ===========================================================
0x00   OK           done
0x01   BAD_OPCODE   opcode is not START, STOP or RESTART
0x02   BAD_OWNER    owner at or beyond OWNERS, disabled, or not allowed on the
                    port by its port mask
0x03   BAD_HANDLE   STOP or RESTART with slot bits at or above SLOT_BITS set
0x04   HORIZON      START or RESTART with a duration of 2^31 or more
0x05   QUOTA        START while the owner's count is at or above its quota
0x06   STALE        STOP or RESTART of a slot that is not ARMED or holds
                    another generation
0x07   NOT_OWNER    STOP or RESTART of a live timer of another owner
0x08   FULL         START while no slot is free anywhere
0x09   FENCED       STOP or RESTART of a timer in a fenced block (section 12)
====== ============ ===========================================================

3.4 Handle
----------

A handle is 32 bits. Bits [19:0] hold the leaf slot and bits [31:20] the
generation. The slot number is the block number times D plus the entry's
offset within the block. Slot bits at or above SLOT_BITS are zero in every
handle that a START returns and in every event. A STOP or RESTART answered
BAD_HANDLE echoes its handle with those bits as sent.

Each slot keeps the generation of its last timer. The generation of a new
handle is the slot's generation plus one, modulo 4,096. An entry zeroed by
software has generation 0, so the first handle of a slot has generation 1.

3.5 Event
---------

An event has 16 bytes in four words.

====== ========= ========== ===================================================
Word   Bits      Field      Meaning
====== ========= ========== ===================================================
0      [31:0]    handle     the timer's handle
1      [31:0]    deadline   the timer's deadline
2      [31:0]    fire tick  value of ``now`` when the leaf produced the event
3      [7:0]     status     EXPIRED 0x01, LOST 0x02
3      [15:8]    owner      owner number
3      [27:16]   tag        the timer's tag
3      [31:28]   reserved   zero
====== ========= ========== ===================================================

3.6 Leaf entry
--------------

A leaf entry is 64 bits, stored little-endian at LEAF_BASE + slot x 8.

========= ========== ==========================================================
Bits      Field      Meaning
========= ========== ==========================================================
[31:0]    deadline   absolute deadline in ticks
[43:32]   generation generation of the slot's current or last timer
[49:44]   owner      owner number
[51:50]   state      FREE 0, ARMED 1, RESERVED 2, 3 is read as FREE
[63:52]   tag        user tag
========= ========== ==========================================================

An ARMED entry is a live timer. A RESERVED entry is held by the slot
allocator for a future START and is no live timer. A freed entry keeps its
generation, and the other fields of a FREE or RESERVED entry have no meaning.

4 Commands
==========

4.1 Acceptance and ingress checks
---------------------------------

A command port accepts beats only while INIT_DONE and ENABLE are both set
(section 10). The time of acceptance is the cycle of the handshake. The
deadline of a START or RESTART is the value of ``now`` plus the duration,
modulo 2^32, with ``now`` taken in one cycle between acceptance and the
response. That cycle is the one in which the command takes its hold on expiry
(C7). The block holds at most 64 such inserts at once, and while all 64 are
held a START or RESTART that has passed checks 1 to 4 below waits at
ingress with no deadline yet, even a START that will then fail its QUOTA
check, and the commands of every port behind it wait too. Its deadline is
then fixed when a hold becomes free, so it is never earlier than the
deadline of an expiry that was decided while it waited.

Ingress checks every command in the order below, and the first check that
fails gives the status. A command that fails here is answered without
reaching any timer.

===== ============ ============================================================
Order Status       Condition
===== ============ ============================================================
1     BAD_OPCODE   opcode is not 0x01, 0x02 or 0x03
2     BAD_OWNER    owner >= OWNERS, the owner's enable is clear, or the
                   owner's port mask has the bit of this port clear
3     BAD_HANDLE   STOP or RESTART, and handle bits [19:SLOT_BITS] are not zero
4     HORIZON      START or RESTART, and duration >= 2^31
5     QUOTA        START, and the owner's count >= its quota
===== ============ ============================================================

A START that passes these checks takes one quota unit of its owner at once.

4.2 START
---------

A START takes a slot from the allocator and answers OK with the new handle.
The slot chosen is free to the design. It is always a slot that holds no live
timer and lies below SLOTS. The timer is ARMED with the deadline, owner and
tag of the command and the handle's generation.

When no slot is ready, the START waits for one. It is answered FULL, with
handle 0, only when no FREE entry is left anywhere, which means that the free
count of the whole heap is zero and the allocator holds no reserved slot. A
FULL START returns its quota unit.

4.3 STOP and RESTART
--------------------

A STOP or RESTART that passes ingress is checked at its leaf entry in the
order below.

===== ============ ============================================================
Order Status       Condition
===== ============ ============================================================
1     FENCED       the block is fenced (section 12)
2     STALE        the entry is not ARMED, or its generation differs from the
                   handle's
3     NOT_OWNER    the entry's owner differs from the command's
===== ============ ============================================================

A successful STOP frees the slot, so the timer ends without an event, and
returns one quota unit to the owner. A successful RESTART writes the new
deadline and keeps the tag and the handle. Both echo the command's handle.

4.4 Port order and arbitration
------------------------------

Each port answers its commands in the order it accepted them. Ports are
served by a weighted round-robin, with weights set in WRR_WEIGHT. A port of
weight w is granted up to w commands in a row while it has commands waiting,
and the grant then passes to the next port after it, in index order wrapping
from the last port to port 0, that has a command waiting. Each port queues
two accepted commands, so acceptance follows the grants, and once the queue
of a port that keeps s_cmd_tvalid asserted is full, its s_cmd_tready is high
in the cycle after each of its grants and low in every other cycle. The order
in which commands of different ports take effect is free to the design.
Every command takes effect at one point between its acceptance and its
response, and commands of one port on one handle take effect in port order.

A port waits for room while 16 of its granted commands have not yet had
their responses presented on m_rsp_tdata. A port keeps its turn while it
waits for room, and the grant waits with it. A port whose response stream
is held back is the exception, so that one stopped stream cannot stop the
other ports. A grant
may pass over a port that waits for room, as if it had no command waiting,
in either of these cases:

* m_rsp_tvalid of the port was asserted and its m_rsp_tready low in the
  cycle before the grant.
* No response of the port was taken (m_rsp_tvalid and m_rsp_tready both
  asserted) in the 64 cycles before the grant.

5 Time base and deadlines
=========================

5.1 Time base
-------------

The time base ``now`` is a 32-bit tick counter, 0 after reset, that wraps
from 2^32 - 1 to 0. With PRESCALE = N (N > 0) it advances by one every N
cycles, and with PRESCALE = 0 it holds still. A change of the PRESCALE value
restarts the count of cycles towards the next tick. NOW reads the time base.

Software can set the time base by a write of NOW, for example to bring it
close to the wrap. The write is accepted only while ENABLE is clear and the
heap is idle (section 8.1). An accepted write sets ``now`` to the written
value and restarts the count of cycles towards the next tick, so ``now``
holds the written value for exactly N cycles before it advances, or for good
with PRESCALE = 0. A read of NOW issued after the write response returns the
new value or a later one.

5.2 Serial order
----------------

Deadlines are compared in serial arithmetic. The key of a deadline is
deadline minus ``now``, taken as a signed 32-bit number, and a smaller key is
earlier. A deadline is due when its key is zero or negative. The horizon
check (duration below 2^31) keeps every key of a live timer below 2^31, so
the order is well defined across the wrap of ``now``.

5.3 Expiry
----------

When the earliest timer is due, the block expires it. Expiry turns an ARMED
entry into an EXPIRED event and frees its slot. The following rules hold for
every EXPIRED event:

* The event is never written before ``now`` reaches its deadline, and its
  fire tick lies between the deadline and ``now`` at the event write.
* EXPIRED events are written to memory in nondecreasing deadline order, over
  all owners. Events of one block with the same deadline leave in slot order,
  except that a timer written at the leaf after such an event (for example a
  new timer in the slot that the event freed) follows it at any slot, because
  its block is expired again. Events of different blocks with the same
  deadline leave in any order.
* While memory answers every read and write within L cycles, an EXPIRED event
  is written no later than 1,024 + 4L cycles after ``now`` reaches its
  deadline, plus L + 64 cycles for each EXPIRED event that was due and not
  yet written at that moment.

LOST events (section 12) are outside the deadline order.

6 Timer life cycle and quota
============================

6.1 Life cycle
--------------

A timer is created by a successful START and ends in exactly one of three
ways: an EXPIRED event, a LOST event, or one successful STOP. A successful
RESTART changes the deadline and the timer goes on. After the end the handle
is stale, and a later STOP or RESTART of it answers STALE, or FENCED while
its block is fenced. The generation has 12 bits, so this holds until the
slot hands out its 4,096th further handle, whose generation equals the
stale one.

The table below lists the states of a slot as software sees them.

============ =================================== ==============================
State        Entered by                          Left by
============ =================================== ==============================
FREE         reset zeroing, STOP, expiry, owner  HARVEST or a STOP's handover
             flush, fence clear                  (to RESERVED)
RESERVED     HARVEST or a STOP's handover, for   START (to ARMED), fence clear
             the allocator
ARMED        START                               STOP (to FREE or RESERVED),
                                                 expiry, owner flush, fence
                                                 clear
============ =================================== ==============================

A successful STOP can hand a slot of its block to the allocator for a later
START. It then turns its own entry RESERVED instead of FREE, or turns another
FREE entry of its block RESERVED and its own entry FREE. The block's count of
FREE entries is the same either way. The STOP's response and the release of
its quota unit do not depend on the handover, and the stopped handle is
stale from then on. A STOP of a fenced block answers FENCED and hands over
no slot, and a fence drops every RESERVED slot of its block from the
allocator, including the ones handed over by STOPs.

6.2 Quota
---------

Each owner has a quota count, equal to the number of its live timers plus the
number of its events written and not yet consumed. The count is kept as
listed below.

=================================== ===========================================
Change                              Effect on the count
=================================== ===========================================
START passes the ingress checks     plus one
START answered FULL                 minus one
successful STOP                     minus one
expiry                              none, the unit moves to the event
CONS_INDEX write accepted           minus the number of events consumed
owner flush (section 13)            reset to the owner's fenced timers
=================================== ===========================================

The QUOTA check reads the count at the moment ingress decides, which lies
between acceptance and the response. A QUOTA register write takes effect for
STARTs decided after its write response. Because the registers keep every
quota at or below its ring size, a ring never overflows and no event is
dropped while memory answers.

7 Event rings
=============

7.1 Ring layout
---------------

Each owner has a ring of 2^k events (k = 4 to 20) at RING_BASE, 16-byte
aligned. Event i of the owner is written to RING_BASE + (i mod 2^k) x 16 as
one AXI write with ``awlen`` 0 and ``awsize`` 4, with the strobes set on
those 16 bytes of the 64-byte beat only. Events of one owner are written in
the order of their index.

The producer index (PROD_INDEX) and the consumer index (CONS_INDEX) count
events modulo 2^(k+1), so a full ring differs from an empty one. The ring
holds PROD_INDEX minus CONS_INDEX (modulo 2^(k+1)) unconsumed events.

7.2 Producer index writeback
----------------------------

The producer index is written to PROD_ADDR as one 32-bit write (``awlen`` 0,
``awsize`` 2, strobes on those 4 bytes) that holds the index in its low bits
and zero above. A writeback is issued only after the write responses of every
event it covers have returned, so the index software reads never runs ahead
of its events. Writebacks may be coalesced, so software can see an index
advance by more than one. Every event is covered by a writeback within
1,024 + 2L cycles of its own write response, and a writeback that awaits its
response never holds up the event writes.

PROD_INDEX reads the index just past the last event of the owner whose write
response has returned, and after a ring failure, the value of the last
successful writeback (section 12.3).

7.3 Consumption
---------------

Software consumes events by writing CONS_INDEX. The write releases the quota
of the events between the old and the new consumer index. It is refused when
the new index lies beyond the producer index, which means when the new index
minus the old (modulo 2^(k+1)) exceeds PROD_INDEX minus the old, or when the
written word has any bit set from bit k + 1 to bit 31.

7.4 Event interrupt
-------------------

The interrupt ``irq_event[o]`` is a level. An event of owner o counts towards
it once a producer-index writeback that covers the event has received its
write response. An error response counts as well, and it also fails the ring
(section 12.3). The interrupt is raised when the number of events counted
since it was last cleared reaches the moderation count (MODERATION[7:0],
where 0 or 1 means every event), or when a counted event has waited the
moderation ticks (MODERATION[31:16], where 0 means no timeout). A
MODERATION write changes neither the count nor a raised interrupt, and both
raise conditions are judged with the new values from then on. An accepted
write of the owner's CONS_INDEX clears the count and the interrupt, which is
low from the cycle after the write response until the next event is counted.
The clear takes effect at one point between the write's address handshake
and its response, so a producer-index write response of the owner that
returns in that interval may be counted before or after the clear, and the
order is free.

8 Register map
==============

Registers are 32 bits wide at byte addresses, and address bits [1:0] are
ignored. Write strobes are ignored, so every write sets the whole register.
An unmapped address answers SLVERR. A write to a read-only register and a
write that a register refuses answer SLVERR and change nothing. A write-only
register reads as zero. Reserved bits read as zero and ignore writes.

8.1 Global registers
--------------------

The global registers are listed below.

======= ============== ====== ============ ====================================
Offset  Name           Access Reset        Fields
======= ============== ====== ============ ====================================
0x0000  ID             RO     0x544D5531   identification
0x0004  GEOMETRY       RO     build        [7:0] D, [11:8] LEVELS,
                                           [15:12] PORTS, [23:16] OWNERS,
                                           [31:24] CACHE_BLOCKS
0x0008  CTRL           RW     0x00000000   [0] ENABLE
0x000C  STATUS         RO     0x00000000   [0] INIT_DONE
0x0010  PRESCALE       RW     0x00000001   [31:0] cycles per tick, 0 holds time
0x0014  NOW            RW     0x00000000   time base
0x0018  ROOT_DL        RO     0x00000000   root deadline
0x001C  ROOT_SLOT      RO     0x00000000   [19:0] root slot, [31] root valid
0x0020  LEAF_BASE_LO   RW     0x00000000   [31:12] leaf region address bits
                                           [31:12], bits [11:0] read as zero
0x0024  LEAF_BASE_HI   RW     0x00000000   [7:0] leaf region address [39:32]
0x0028  WRR_WEIGHT     RW     0x11111111   [4p+3:4p] weight of port p
0x002C  PREFETCH_LEAD  RW     0x00000140   [15:0] prefetch lead in cycles
0x0030  FENCE_CLEAR    WO     none         [BLOCK_BITS-1:0] block number
0x0034  SWEEP_CTRL     RW     0x00000000   [5:0] owner, [8] flush, [9] rebuild
0x0038  SWEEP_STATUS   RO     0x00000000   [0] busy, [31:8] fenced timers
                                           kept by the last flush
0x0040  IRQ_STATUS     RW1C   0x00000000   [0] memory error
0x0044  IRQ_ENABLE     RW     0x00000000   [0] memory error
0x0050  ERR_INFO       RO     0x00000000   [3:0] kind, [13:8] owner,
                                           [16] owner known, [31] valid
0x0054  ERR_ADDR_LO    RO     0x00000000   address [31:0] of the first error
0x0058  ERR_ADDR_HI    RO     0x00000000   [7:0] address [39:32]
0x005C  ERR_COUNT      RO     0x00000000   memory errors since reset
======= ============== ====== ============ ====================================

The following notes complete the table.

* A write of CTRL sets ENABLE at any time. ENABLE only gates the command
  ports. Timers keep expiring and events keep being written while it is clear.
  A CTRL write takes effect for commands offered after its write response.
* A write of NOW is refused while ENABLE is set or the heap is busy. The heap
  is busy while the root register is valid, while a command is between its
  acceptance and its response, while a START or RESTART is between its
  acceptance and the update of the root, and while an expiry is outstanding.
  A refused write can be repeated until it is accepted. Because every command
  accepted before the write is part of the busy condition, no command can
  take its deadline from one time base and enter the heap under the other.
* ROOT_DL and ROOT_SLOT show the root register. While nothing is in flight,
  the root is valid exactly when a live timer exists outside fenced blocks,
  ROOT_DL is the earliest deadline and ROOT_SLOT is the lowest slot among the
  timers with that deadline.
* LEAF_BASE must be written while ENABLE is clear and before it is first set,
  and must not change afterwards until a reset.
* In WRR_WEIGHT, a weight of 0 acts as 1. Fields of ports at or beyond PORTS
  read as zero and ignore writes, so a build with fewer than 8 ports resets
  only the fields of its own ports to 1.
* GEOMETRY holds D itself in [7:0] (not its logarithm).
* FENCE_CLEAR and SWEEP_CTRL are described in sections 12.2 and 13. A write
  of FENCE_CLEAR is answered once the fence clear has entered the operation
  window, so the write response can be delayed while an earlier fence clear
  is still under way. Block bits at or above BLOCK_BITS are ignored.
  SWEEP_CTRL reads the value of its last accepted write.
* ``irq_error`` is IRQ_STATUS[0] AND IRQ_ENABLE[0]. Every memory error
  response (SLVERR or DECERR) sets IRQ_STATUS[0] and adds one to ERR_COUNT,
  which saturates at 2^32 - 1. A read burst counts once, however many of its
  beats carry an error. The error log (ERR_INFO, ERR_ADDR_LO,
  ERR_ADDR_HI) holds the first error since reset or since IRQ_STATUS[0] was
  last cleared, and a clear of IRQ_STATUS[0] also clears ERR_INFO.valid.
* An error and a clear of IRQ_STATUS[0] are ordered by two points at the
  ports: the handshake of the error response at the memory port (the
  write response, or the read beat that carries the error) and the first
  cycle in which ``s_axil_bvalid`` presents the clear's write response. An
  error that reaches the memory port no more than 4 cycles before that
  cycle, or later, is logged as the first error after the clear. An event
  or producer-index write error that arrives earlier is taken before the
  clear, so the clear removes it from IRQ_STATUS[0] and the log. For a leaf
  block error that arrives earlier the order is free, because its report
  waits for the end of its burst and for the leaf cache.
* The error kinds and what the log records for each are listed below. A leaf
  block error has no owner, because a block holds timers of many owners.
* PREFETCH_LEAD sets how early the blocks of the next deadline are fetched.
  The blocks of a deadline T are asked for once the tick at which ``now``
  reaches T begins within PREFETCH_LEAD cycles (Uglich-TMU Unit Interfaces,
  section 4.6). The reset
  value of 320 cycles covers one fill round trip at a 200-cycle memory
  latency with a margin. A write takes effect for the walks that start after
  its write response.

  ==== ===================== =================================== ===========
  Kind Access                ERR_ADDR                            Owner
  ==== ===================== =================================== ===========
  1    leaf block read       address of the block                not known
  2    leaf block write      address of the block                not known
  3    event write           address of the event                the ring's
  4    producer writeback    PROD_ADDR of the owner              the ring's
  ==== ===================== =================================== ===========

* Addresses 0x003C, 0x0048, 0x004C, 0x0060 to 0x0FFF and 0x2000 to
  0xFFFF are unmapped.

8.2 Owner registers
-------------------

The registers of owner o lie at 0x1000 + o x 0x40. Owners at or beyond OWNERS
are unmapped. Each owner has the registers below.

======= ============== ====== ============ ====================================
Offset  Name           Access Reset        Fields
======= ============== ====== ============ ====================================
+0x00   OWNER_CTRL     RW     0x0000FF00   [0] enable, [15:8] port mask
+0x04   QUOTA          RW     0x00000000   [20:0] quota
+0x08   RING_BASE_LO   RW     0x00000000   ring address [31:4], [3:0] read
                                           as zero
+0x0C   RING_BASE_HI   RW     0x00000000   [7:0] ring address [39:32]
+0x10   RING_SIZE      RW     0x00000004   [4:0] log2 of the event count
+0x14   PROD_ADDR_LO   RW     0x00000000   writeback address [31:2], [1:0]
                                           read as zero
+0x18   PROD_ADDR_HI   RW     0x00000000   [7:0] writeback address [39:32]
+0x1C   MODERATION     RW     0x00000000   [7:0] event count, [31:16] ticks
+0x20   PROD_INDEX     RO     0x00000000   [20:0] producer index
+0x24   CONS_INDEX     RW     0x00000000   [20:0] consumer index
+0x28   COUNT          RO     0x00000000   [20:0] quota count
+0x2C   RING_STATUS    RO     0x00000000   [0] failed
+0x30   START_COUNT    RO     0x00000000   successful STARTs
+0x34   STOP_COUNT     RO     0x00000000   successful STOPs
+0x38   EXPIRE_COUNT   RO     0x00000000   EXPIRED events written
+0x3C   ERROR_COUNT    RO     0x00000000   events discarded by a failed ring
======= ============== ====== ============ ====================================

The refusals below are answered SLVERR and change nothing.

============== =================================================================
Register       A write is refused when
============== =================================================================
QUOTA          QUOTA[20:0] of the written word is larger than 2^RING_SIZE
RING_BASE_LO,  the owner is enabled or its COUNT is not zero
RING_BASE_HI
RING_SIZE      the owner is enabled, its COUNT is not zero, or RING_SIZE[4:0] of
               the written word (k) lies outside 4 to 20 or 2^k is smaller than
               the QUOTA
PROD_ADDR_LO,  the owner is enabled or its COUNT is not zero
PROD_ADDR_HI
CONS_INDEX     the whole written word fails the check of section 7.3
============== =================================================================

An accepted write of a ring register (RING_BASE, RING_SIZE, PROD_ADDR) sets
PROD_INDEX and CONS_INDEX of the owner to 0, clears its interrupt count, its
interrupt and RING_STATUS.failed. A producer-index writeback already issued
completes at the old address. The port mask holds one bit per port, and bits
of ports at or beyond PORTS have no effect.

The four counters count from reset, wrap modulo 2^32 and are changed by
nothing else. START_COUNT counts STARTs answered OK and STOP_COUNT STOPs
answered OK, each before the response leaves its port. EXPIRE_COUNT counts
EXPIRED events of the owner whose event write received an OKAY response.
ERROR_COUNT counts the owner's events that a failed ring discarded
(section 12.3), EXPIRED and LOST alike. A read of a counter returns its value as
of the cycle after the read address is accepted, and its response comes two
cycles later than that of another register. In the first OWNERS cycles after
reset a counter read waits for the counters to be cleared.

9 Leaf region
=============

The leaf region holds every leaf entry. Block b lies at LEAF_BASE + b x 8D
bytes and holds the entries of slots bD to bD + D - 1 in slot order. Software
must zero the whole region (LEAF_BYTES) before it sets ENABLE, which makes
every entry FREE with generation 0.

The block caches leaf blocks and writes them back later. The memory accesses
that it makes are listed below, and it makes no other.

=================== ========================================= ==================
Access              Address and shape                         When
=================== ========================================= ==================
leaf block read     block address, one INCR burst of the      miss, prefetch
                    whole block (64-byte beats, or one
                    32-byte beat where D = 4)
leaf block write    block address, same shape, strobes on     eviction of a
                    the entries written while the block was   written block
                    resident
event write         section 7.1                               event
producer writeback  section 7.2                               after events
=================== ========================================= ==================

A read of a block is never issued while a write of that block awaits its
write response. While no command, event or memory transfer is in flight, the
region agrees with the live timers except in at most CACHE_BLOCKS blocks that
are held in the cache. Where it agrees, each ARMED entry is a live timer with
its deadline, generation, owner and tag, and each other entry holds the
generation of the slot's last timer.

10 Reset and initialization
===========================

``rst_n`` is asserted asynchronously and released synchronously inside the
block. A reset returns every register to its reset value, sets ``now`` to 0,
and discards every timer, command, response, event and memory transfer in
flight, including those issued to memory and not yet answered. While reset is
asserted, every ready and valid output is low. Memory must be reset with the
block, and software must zero the leaf region again before it sets ENABLE.

After reset the block runs an initialization walk over its on-chip state.
STATUS.INIT_DONE is set when it ends. Each command port holds ``s_cmd_tready``
low until INIT_DONE and ENABLE are both set. The block issues no memory
access before ENABLE is first set after a reset, because until then the leaf
region may hold stale entries and LEAF_BASE may not be programmed.

The release of ``rst_n`` passes a two-stage synchronizer, so the logic leaves
reset at the second rising edge of ``clk`` after ``rst_n`` rises. From the
third rising edge on, the memory master holds ``bready`` and ``rready`` high,
and ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are high
except as follows. ``s_axil_awready`` is low from the address handshake of a
write, and ``s_axil_wready`` from its data handshake, until its write
response is presented. ``s_axil_arready`` is low from the address handshake
of a read until its read response is accepted. A register request presented
earlier, for example in the first cycle after ``rst_n`` rises, is held by the
master until the register port accepts it and is then answered normally.

11 Concurrency
==============

This section gives the outcome, or states that the order is free, wherever
requests can meet on one timer, block or resource.

11.1 Timers and blocks
----------------------

C1. Operations on one leaf block (commands, expiries, slot harvests, sweeps
and fence clears) take effect one at a time, in the order in which they
entered the block's queue. Commands of one port enter in port order. When an
expiry and a command reach the queue in the same cycle, the expiry enters
first.

C2. Responses leave each port in the order of its commands, whatever the
outcome and whether or not the command reached its leaf entry.

C3. A command that misses in the leaf cache waits for its block, and every
later operation on that block waits behind it, so a miss never reorders
operations on one block.

C4. A read of a leaf block is not issued while a write of the same block
awaits its write response.

C5. Changes to a block's minimum reach the root in the order in which the
block changed, so the last change wins.

C6. A STOP or RESTART that meets the expiry of its timer, including one that
arrives in the cycle in which the root matches, is decided by C1. When the
expiry takes effect first, the event is written and the STOP or RESTART
answers STALE. Otherwise the STOP succeeds and no event is ever written for
the timer, or the RESTART succeeds and the timer goes on with its new
deadline. A STOP or RESTART never answers STALE for a live timer that was not
due when its response left the port.

C7. Events leave in nondecreasing deadline order even when an insert is slow
or fails. The block holds back an expiry while a START or RESTART accepted
with an earlier deadline than the root's has not yet reached the root. Every
such insert releases its hold exactly once, whether it succeeds, fails, is
merged or changes no minimum, so a failed or merged insert never stops
expiry.

C8. A RESTART can merge into an older RESTART of the same handle and owner
that has not yet started, only when no other operation on the block lies
between the two. Both responses then carry the one outcome, the older
deadline is never written, and the merged operation carries the younger
deadline and the younger command's hold on expiry (C7), so the hold keeps the
deadline that will be written. Software sees the same result as if the two
had taken effect one after the other with no expiry between.

C9. A slot is handed to one START at a time. A slot held by the allocator is
RESERVED in its block and is held nowhere else, and free counts change only
from results at the leaf, so no slot is handed out twice or lost.

C12. A fence takes effect at the fill error. Operations of the block that
completed before it keep their outcome, and every later STOP or RESTART of
the block answers FENCED until the fence is cleared. A fence clear is
ordered with the other operations of its block by C1, so a STOP ordered
after it finds its slot FREE and answers STALE, and its LOST event has been
produced, and is written to the ring like any event.

C13. A flush and an expiry of one of the owner's timers meet by C1. Either
the EXPIRED event is written and its quota is released at the end of the
flush, or the timer is freed by the walk and no event is written for it.

11.2 Quota and rings
--------------------

C10. The release of a CONS_INDEX write takes effect before its write
response. A START whose QUOTA check falls between the write and its response
sees the count before or after the release, and the order is free. The same
holds for a QUOTA write, and for a successful STOP, whose release takes
effect before its response. A change of an owner's enable or port mask takes
effect for commands accepted after its write response, and commands accepted
before it complete normally.

C11. Ring registers can change only while the owner is disabled and its count
is zero, so no event of that owner can be in flight. Events are written and
indices kept for a disabled owner as for an enabled one. A CONS_INDEX write
is checked against PROD_INDEX at the moment it takes effect.

11.3 Registers
--------------

A read of a register that changes with traffic (NOW, ROOT_DL, ROOT_SLOT,
PROD_INDEX, COUNT) returns its value in one cycle between the address
handshake and the read response. Register writes take effect in the order of
their write responses.

12 Memory errors and fencing
============================

12.1 Fill errors
----------------

A read error (SLVERR or DECERR) on the fill of a leaf block fences the block.
Its waiting and later STOP and RESTART commands answer FENCED. Its on-chip
entry is invalidated, so expiry never waits on it, and the allocator takes no
slot from it. Its timers are frozen and stay charged to their owners. The
error is logged and sets IRQ_STATUS[0] (section 8.1). A prefetch of a fenced
block is dropped, and a fill error of a prefetch fences the block as well.

When a block is fenced, its FREE count is removed from the free-count tree,
so that a START answers FULL rather than waiting for a slot of a fenced
block, and its reserved slots leave the allocator. A START that has already
taken a slot of the block and whose leaf write meets the fence is delivered
as a LOST event with the START's deadline, owner, tag and handle, because its
response has already been sent. Its entry is still written to memory,
RESERVED with the handle's generation and under the byte strobes of that
entry alone, so the fence clear frees the slot with that generation and the
next handle of the slot is a new one (section 3.4). A LOST START in a block
fenced by a write error (section 12.3) writes its entry in the same way.

A write error on the entry of a LOST START is logged like that of any
writeback. The entry may then keep the generation before the LOST one, so
software must zero the block before it clears the fence, as section 12.3
requires.

Fences are kept for every block, so a block stays fenced until a fence clear
or a reset, whether or not it is held in the cache.

12.2 Fence clear
----------------

A write of the block number to FENCE_CLEAR reads the block again and
delivers each ARMED entry as a LOST event, in slot order. The read waits for
the write responses of every earlier write of the block (C4), those of LOST
STARTs included, so it finds the generations that they wrote. The fire tick
of a LOST event is ``now`` at delivery. The quota unit of each such timer moves to
its event. It then turns every ARMED and RESERVED entry of the block to
FREE, keeping each generation, recounts the block's FREE entries into the
free-count tree and unfences the block. Fenced timers never return to the
heap, so LOST events stay outside the deadline order and never disturb the
serial order of keys. A FENCE_CLEAR of a block that is not fenced changes
nothing. The fence is judged when the fence clear enters the operation
window, which happens before the write of FENCE_CLEAR is answered. A block
that is fenced after that, while the clear still waits behind earlier
operations of the block, keeps its fence, and a START ordered behind the
clear meets the fence and is delivered as a LOST event. A START whose slot
was taken from the allocator and then turned FREE by a fence clear ordered
ahead of it is delivered as a LOST event too, so every START still ends
exactly once. That entry stays FREE and takes the START's generation, so the
FREE counts do not change and the next handle of the slot is again a new
one. A FENCE_CLEAR whose read fails again keeps the block fenced, and that
error is logged like any other.

12.3 Write errors
-----------------

A write error on the writeback of a leaf block fences the block. Its ARMED
timers, still held in the writeback buffer, are delivered as LOST events,
and their slots count as FREE in no tree until the fence is cleared.
Software must zero the block in memory before it clears the fence.

A write error on an event or producer-index write sets RING_STATUS.failed and
clears the owner's enable. The owner's undelivered events, meaning those not
covered by a producer-index writeback that received OKAY, and all its later
events are counted in ERROR_COUNT and discarded, and their quota units are
returned. No error waits for anything but room in the event buffer, so no
error can hang the block.

12.4 Reserved window entries
----------------------------

The operation window holds one entry for a slot HARVEST and one for a
FENCE_CLEAR, which neither commands nor sweeps can take. A START that waits
for a slot can therefore never lock out the HARVEST it waits for, and a fence
clear always finds an entry. A sweep holds at most four entries at a time.

13 Owner flush and rebuild
==========================

A flush (SWEEP_CTRL.flush with the owner number) is allowed only while the
owner is disabled, and is refused otherwise. The block first waits until no
command of the owner is between its acceptance and its response. It then
walks every leaf block that holds a timer or a reserved slot, or is fenced,
through the operation queue, frees every ARMED entry of the owner without an
event, returns its quota unit and re-emits each block's minimum. Blocks that
the free counts show empty are skipped. The owner's buffered events are
written or discarded, and the flush waits for the responses of every event
and producer-index write of the owner. Only then does it set the ring
indices to 0 and release the quota of the unconsumed events.
RING_STATUS.failed is kept until a ring register write. After the
flush, COUNT holds only the owner's timers in fenced blocks, and
SWEEP_STATUS[31:8] reports that number. Timers of the owner that expire
while the walk runs are written to the ring as usual, and their events are
released with the others at the end.

A rebuild (SWEEP_CTRL.rebuild) walks the same blocks and re-emits the
minimum of each block without changing any entry. A fenced block is passed
over by both walks and keeps its entries and its invalid on-chip entry.

SWEEP_STATUS.busy is set from the write response of an accepted SWEEP_CTRL
write until the walk has ended. A write of SWEEP_CTRL is refused when busy is
set, when the owner is at or beyond OWNERS, when flush and rebuild are not
exactly one, or for a flush of an enabled owner. Both walks run concurrently
with traffic and obey C1. An owner's enable may be set again as soon as busy
has cleared.

14 Performance targets
======================

Targets are measured at D = 8, LEVELS = 4 and CACHE_BLOCKS = 4, with memory
at 200 cycles of read latency, 200 cycles of write response latency and 16
reads in flight, and at 384 MHz. The targets are listed below.

============================= ================================== ==============
Measure                       Condition                          Target
============================= ================================== ==============
command throughput            40/30/30 RESTART/START/STOP mix,   96 M/s, one
                              90% leaf cache hits                command per 4
                                                                 cycles
command throughput on misses  uniformly random handles           24 M/s, one
                                                                 per 16 cycles
start latency under fill      mean at 95% fill against 10% fill  at most 1.25
                                                                 times
expiry timeliness             half the random-handle load,       99.9% within
                              1 us tick (PRESCALE 384)           2 ticks
expiry burst                  4,096 deadlines on one tick        12 M events/s,
                                                                 32 cycles each
============================= ================================== ==============
