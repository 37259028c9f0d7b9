Ludza-TM is configured and observed through an APB4 slave on the core clock
``clk``. Registers are 32 bits wide and word aligned, and the APB address is a
16-bit byte offset from the block's base. ``pprot`` is ignored. The C header
``sw/ltm_regs.h`` gives every offset, field mask and shift in this map.

The map is the same in the one-lane build and the two-lane build (400G port
group) except where a section says otherwise: the breakout codes that
``MODE`` accepts and its reset value, and the ``WRONG_LANE`` status bit and
event counter, which only the two-lane build has.

Transfers
~~~~~~~~~

A transfer is decoded in its setup phase. Every access completes in its first
access cycle with no wait state, except a read of the queue or group
statistics, which takes exactly one wait state, and a read of the low word of
a per-queue counter, which takes exactly three. A statistics read loads the
queue or group number into the statistics select in its setup phase, the
owning unit registers the selected entry in the first access cycle, and the
value is returned in the second.

=====  =========================  =========================
Cycle  Any other access           Statistics read
=====  =========================  =========================
t      setup                      setup, select loaded
t+1    access, ``pready`` high    access, ``pready`` low
t+2                               access, ``pready`` high
=====  =========================  =========================

The block answers with ``pslverr`` in these cases:

- the address is unmapped, which includes 0x5000 and above and a non-zero
  ``paddr[1:0]``
- a write to a read-only register
- a write whose ``pstrb`` is not ``4'b1111``
- a write refused by the rules of its register (value out of range, or a port
  that is not drained)

A refused write changes nothing. Reads ignore ``pstrb``. Reading the write-only
``QUEUE_FLUSH`` register returns zero without an error.

A read returns the register as sampled at the clock edge that ends its setup
phase. A write takes effect at the edge that ends its access cycle, so a transfer that follows it
back to back already sees the new value. The checks of a write, including the
``PORT_DRAINED`` bits it depends on, are made on the values seen in its setup
phase.

Numeric registers, the shadowed ones included, check the whole written word
against their range, so a value with any bit set above the field is refused.
Bit-mask registers (``PORT_ENABLE``, ``INT_STATUS``, ``INT_ENABLE``,
``STRICT_CLASSES``, ``LOSSLESS``, ``ECN_CTRL``) and ``COMMIT`` ignore written
bits above their fields. Unused bits read as zero everywhere.

Address map
~~~~~~~~~~~

=================  ===========================================  ==========
Range              Contents                                     State
=================  ===========================================  ==========
0x0000 - 0x00FF    Global control, status and interrupts        in use
0x0100 - 0x01FF    Event counters                               in use
0x0200 - 0x02FF    Port settings                                in use
0x0300 - 0x03FF    Port shapers (shadowed)                      in use
0x0400 - 0x04FF    Queue DWRR weights                           in use
0x0500 - 0x07FF    Scheduler tiers and aging (shadowed)         in use
0x0800 - 0x0BFF    Queue shapers (shadowed)                     in use
0x0C00 - 0x0FFF    PFC settings (shadowed) and XOFF state       in use
0x1000 - 0x13FF    Queue statistics                             in use
0x1400 - 0x17FF    Group statistics                             in use
0x1800 - 0x1FFF    Pause-storm watchdog (shadowed) and status   in use
0x2000 - 0x2FFF    Commit, pools and admission thresholds       in use
                   (shadowed)
0x3000 - 0x4FFF    Per-queue enqueue, drop and mark counters    in use
0x5000 - 0xFFFF    Unassigned                                   unmapped
=================  ===========================================  ==========

Inside a range that is in use, an offset not listed below is unmapped.

Global registers
~~~~~~~~~~~~~~~~

======  ===============  ======  ============  ======================================
Offset  Name             Access  Reset         Description
======  ===============  ======  ============  ======================================
0x0000  MODE             RW      0x0 or 0x1    Breakout mode
0x0004  PORT_ENABLE      RW      0x00          Port enable, bit p for port p
0x0008  PORT_DRAINED     RO      live          Port drained, bit p for port p
0x000C  DWRR_QUANTUM     RW      0x4800        DWRR quantum in bytes (18,432)
0x0010  QUEUE_FLUSH      WO      n/a           Starts a flush of one queue
0x0014  FLUSH_DONE_LO    RO      0xFFFFFFFF    Flush done, bit q for queue q (0-31)
0x0018  FLUSH_DONE_HI    RO      0xFFFFFFFF    Flush done, bit q-32 for queue q (32-63)
0x0020  STATUS           RO      live          Initialisation and pool state
0x0024  FREE_CELLS       RO      live          Free cell count
0x0030  INT_STATUS       RW1C    0x000         Sticky status bits
0x0034  INT_ENABLE       RW      0x000         Interrupt enable, same layout
======  ===============  ======  ============  ======================================

MODE
^^^^

``MODE[1:0]`` selects the breakout mode. A code names the same ports in both
builds, and the two-lane build runs them at twice the speed:

====  ===========  ================  ================
Code  Ports        One-lane build    Two-lane build
====  ===========  ================  ================
0     0 and 1      2x100G, reset     refused
1     0 to 3       4x50G             4x100G, reset
2     0 to 7       8x25G             8x50G
====  ===========  ================  ================

A write of 3 or above is refused, and so is code 0 in the two-lane build. A
200G port would own a whole dequeue half, and its queue could be popped only
every second cycle, below the packet rate of one 200G stream.
A write that changes the mode is refused unless every port inside the old or
the new mode is drained. Writing the current mode is always accepted.

For example, going from 2x100G to 4x50G needs ports 0 to 3 drained, which in
practice means disabling ports 0 and 1 and waiting for ``PORT_DRAINED[1:0]``.

PORT_ENABLE and PORT_DRAINED
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A port carries traffic while its ``PORT_ENABLE`` bit is set and it lies inside
the breakout mode. A write that sets a bit that was clear is refused unless
that port's ``PORT_DRAINED`` bit is set. Clearing bits is always accepted, and
so is rewriting a bit that is already set.

``PORT_DRAINED`` bit p is set while port p has no packet in admission, all
eight of its queues are empty, nothing of it is in the scheduler or the
dequeue engine, and it has no outstanding egress credit.

DWRR_QUANTUM
^^^^^^^^^^^^

The DWRR quantum in bytes for weight 1. A queue of weight w receives w times
the quantum per round. Accepted values are 18,432 (the specification's minimum)
to 1,048,575. Any other value is refused.

QUEUE_FLUSH and FLUSH_DONE
^^^^^^^^^^^^^^^^^^^^^^^^^^

Writing a queue number from 0 to 63 to ``QUEUE_FLUSH`` starts a flush of that
queue and clears its ``FLUSH_DONE`` bit. The bit returns to 1 once the queue is
empty, has nothing in flight and every packet popped by the flush has been
released. A packet picked before the flush does not hold ``FLUSH_DONE`` back,
and its cells can still be leaving. A value of 64 or above is refused. Queue q
is port q / 8, class q mod 8.

The flush is seen by a ``FLUSH_DONE`` read whose setup phase is at least two
cycles after the write's access cycle. A read issued back to back with the
write can still return the old bit, so software should leave one idle cycle
before it polls.

STATUS and FREE_CELLS
^^^^^^^^^^^^^^^^^^^^^

===  ==========  ==========================================================
Bit  Name        Meaning
===  ==========  ==========================================================
0    INIT_DONE   The cell pool has finished its sweep after reset
1    POOL_EMPTY  No cell pointer can be allocated now (level)
===  ==========  ==========================================================

``FREE_CELLS`` holds the cell pool's free count in its low 15 bits (12 bits
in the reduced build of 2,048 cells).

INT_STATUS and INT_ENABLE
^^^^^^^^^^^^^^^^^^^^^^^^^

Each ``INT_STATUS`` bit is set by its event and stays set until software
writes a 1 to it. If the event comes in the same cycle as the clearing write,
the bit stays set. ``irq`` is the OR of the bits set in both ``INT_STATUS``
and ``INT_ENABLE``. It is a level from a register.

===  ===============  ===========================================================
Bit  Name             Set by
===  ===============  ===========================================================
0    POOL_EXHAUSTED   The pool reports no allocatable pointer after ``init_done``
1    NO_SOP           A first beat without ``enq_sop``
2    SOP_INSIDE       ``enq_sop`` inside a packet
3    CELL_COUNT       A packet whose cell count does not match its length
4    BAD_LEN          A length of 0 or over 9,216 bytes
5    EMPTY_MASK       An empty port mask
6    PORT_DOWN        A packet to a port that is disabled or outside the mode
7    MCAST            A multicast drop (lack of replica ids)
8    CREDIT_OVER      An egress credit returned with nothing outstanding, any port
9    REL_EARLY        A release ignored because it came before ``init_done``
10   CREDIT_EARLY     A credit ignored because it came before ``init_done``
11   LOSSLESS_DROP    A lossless packet dropped because its headroom was full
12   STORM            A lossless class of a port entered a pause storm
13   WRONG_LANE       A packet on the enqueue lane that its ingress port is not
                      bound to (two-lane build only)
===  ===============  ===========================================================

Bits 1 to 7 and 13 follow the admission event of the same name, and their
packets are dropped. In the two-lane build ingress port p enqueues on lane
p mod 2, and a packet whose ``enq_src_port`` belongs to the other lane sets
``WRONG_LANE``. The one-lane build has no bit 13, which reads as zero there and
ignores a written one. An event on either lane sets its bit.

Event counters
~~~~~~~~~~~~~~

The event counters are read-only 32-bit counters that saturate at
0xFFFFFFFF. They are cleared by reset only. Counter i is at 0x0100 + 4 x i.

=====  ======  ==================  ==============================================
Index  Offset  Name                Counts
=====  ======  ==================  ==============================================
0      0x0100  CNT_ADMIT           Packets admitted
1      0x0104  CNT_NO_SOP          First beats without ``enq_sop``
2      0x0108  CNT_SOP_INSIDE      ``enq_sop`` inside a packet
3      0x010C  CNT_CELL_COUNT      Cell count mismatches
4      0x0110  CNT_BAD_LEN         Bad lengths
5      0x0114  CNT_EMPTY_MASK      Empty port masks
6      0x0118  CNT_PORT_DOWN       Packets to a port that is down
7      0x011C  CNT_DISCARD         Packets with ``enq_discard``
8      0x0120  CNT_MCAST           Multicast drops, packets dropped for lack of
                                   replica ids
9      0x0124  CNT_THRESHOLD       Packets dropped by an admission threshold
10     0x0128  CNT_REL_EARLY       Releases ignored before ``init_done``
11     0x012C  CNT_CREDIT_EARLY    Credit pulses ignored before ``init_done``
12     0x0130  CNT_LOSSLESS_DROP   Lossless packets dropped with full headroom
13     0x0134  CNT_ECN_MARK        Packets admitted with an ECN mark
14     0x0138  CNT_ECN_DROP        Packets dropped on an ECN ramp
15     0x013C  CNT_AGED            Aged packets removed from their queues
16     0x0140  CNT_WD_DROP         Packets dropped because their queue is in a
                                   pause storm
17     0x0144  CNT_WRONG_LANE      Packets dropped on the wrong enqueue lane
                                   (two-lane build only, unmapped otherwise)
=====  ======  ==================  ==============================================

Counters 0 to 9, 12 to 14 and 17 count the admission events of those names, and
``CNT_AGED`` counts aged packets at their removal. A credit
pulse on several ports in one cycle adds one per port to ``CNT_CREDIT_EARLY``.
In the two-lane build an event on both lanes in one cycle adds two, and so do
aged packets removed by both halves in one cycle.

The event pulses reach the counters and the status bits through two registers.
An event sampled in cycle t is seen by a read whose setup phase is in cycle
t + 2 or later, and ``irq`` is high from cycle t + 3 if the bit is enabled. An
admission event is sampled in cycle t + 4 for the beat accepted in cycle t that
causes it, when admission does not stall, and a credit or release event in the
cycle after its pulse. A write to ``INT_STATUS`` or ``INT_ENABLE`` changes
``irq`` from the second cycle after its access cycle.

Port settings
~~~~~~~~~~~~~

======================  ============  ======  ===============================
Offset                  Name          Access  Description
======================  ============  ======  ===============================
0x0200 + 4 x p (p 0-7)  CREDIT_DEPTH  RW      Egress credit depth of port p
======================  ============  ======  ===============================

``CREDIT_DEPTH[7:0]`` resets to 16. Values 1 to 255 are accepted, 0 is refused.
The calendar grants a cell to port p while its outstanding count is below this
depth, and a new depth applies from the second cycle after the write's access
cycle.

Queue DWRR weights
~~~~~~~~~~~~~~~~~~

=======================  ===========  ======  ====================================
Offset                   Name         Access  Description
=======================  ===========  ======  ====================================
0x0400 + 4 x q (q 0-63)  DWRR_WEIGHT  RW      DWRR weight of queue q
=======================  ===========  ======  ====================================

``DWRR_WEIGHT[7:0]`` holds the weight itself, 1 to 128, and resets to 1. A
value of 0 or over 128 is refused. The scheduler receives the weight minus
one.

Statistics
~~~~~~~~~~

The statistics give the live occupancy of one queue or one priority group, so
that a test can compare them with the sums it recomputes. Each entry has a
16-byte slot. Reads take one wait state. All values are cell or packet counts
in the low 15 bits (12 bits in the reduced build). Writes are refused.

Queue q (0 to 63) has its slot at 0x1000 + 16 x q:

======  ===============  =========================================
Offset  Name             Value
======  ===============  =========================================
+0x0    Q_PACKETS        Packets in the queue
+0x4    Q_RESV_CELLS     Cells counted against the queue minimum
+0x8    Q_SHARED_CELLS   Cells counted against the shared pool
+0xC    Q_WATERMARK      Highest cell count since the last read
======  ===============  =========================================

Priority group g (0 to 63, g = ingress port x 8 + priority) has its slot at
0x1400 + 16 x g:

======  =================  =========================================
Offset  Name               Value
======  =================  =========================================
+0x0    G_RESV_CELLS       Cells charged as reserved
+0x4    G_SHARED_CELLS     Cells charged to the shared pool
+0x8    G_HEADROOM_CELLS   Cells charged to headroom
+0xC    G_WATERMARK        Highest cell count since the last read
======  =================  =========================================

A watermark is the highest count (for a queue reserved plus shared cells, for a
group reserved, shared and headroom cells) reached since the last read of that
word. A read returns it and sets it to the current count, and reset sets it to
zero.

Shadow registers and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every setting in the ranges marked shadowed is held twice. A write goes into the
shadow copy, and a read returns the shadow copy. Writing 1 to ``COMMIT`` copies
every shadow register into the live set in one cycle, at the end of the
write's access cycle. The units use only the live set. So software can rewrite
any number of thresholds, alphas, headroom sizes, ECN ramps, PFC settings,
scheduler tiers, shapers and aging limits and apply them together. What a
decision in flight sees is stated under Requests that meet in the interface
document. The reset value of a shadowed register is also the reset value of
its live copy.

The live statuses ``EGRESS_USED``, ``INGRESS_USED`` and ``PFC_XOFF_LO`` and
``PFC_XOFF_HI`` are read-only and not shadowed.

Admission thresholds and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===========================  =============  ======  ==========  ===========================================
Offset                       Name           Access  Reset       Description
===========================  =============  ======  ==========  ===========================================
0x2000                       COMMIT         WO      n/a         Write 1 to apply every shadow register
0x2004                       EGRESS_POOL    RW      NUM_CELLS   Egress shared pool size in cells
0x2008                       INGRESS_POOL   RW      POOL_RST    Ingress shared pool size in cells
0x200C                       EGRESS_USED    RO      live        Shared cells of all queues
0x2010                       INGRESS_USED   RO      live        Shared cells of all groups
0x2014                       MC_ID_POOL     RW      NUM_REP     Shared replica id pool size in ids
0x2018                       MC_IDS_USED    RO      live        Shared replica ids of all groups
0x2100 + 4 x q (q 0-63)      Q_MIN          RW      0           Reserved minimum of queue q in cells
0x2200 + 4 x q               Q_ALPHA        RW      15          Alpha code of queue q
0x2300 + 4 x g (g 0-63)      G_ALPHA        RW      15          Alpha code of group g
0x2400 + 4 x g               G_HEADROOM     RW      0           Headroom of group g in cells
0x2500 + 4 x g               G_XON_HYST     RW      0           XON hysteresis of group g in cells
0x2600 + 16 x q              ECN_KMIN       RW      0           Ramp start of queue q in cells
0x2604 + 16 x q              ECN_KMAX       RW      0           Ramp end of queue q in cells
0x2608 + 16 x q              ECN_PMAX       RW      0           Probability at the ramp end, in 1/65536
0x260C + 16 x q              ECN_SLOPE      RW      0           Probability per cell, in 1/65536
0x2A00 + 4 x q               ECN_CTRL       RW      0           Bit 0 ENABLE marks ECN-capable packets,
                                                                bit 1 DROP drops lossy ones that are not
0x2B00 + 4 x g               G_MC_IDS       RW      NUM_REP     Replica id limit and id headroom of group g
0x2C00 + 4 x g               G_MC_IDS_USED  RO      live        Replica ids held by group g
===========================  =============  ======  ==========  ===========================================

Group g is ingress port g / 8, priority g mod 8. Writing ``COMMIT`` with bit 0
clear does nothing, and ``COMMIT`` reads as zero without an error.
``INGRESS_POOL`` resets to the largest pool that keeps the buffer partition with
the other reset values, shown as POOL_RST in the table (its value is given under
Buffer partition).
``EGRESS_POOL``, ``INGRESS_POOL``, ``Q_MIN``, ``G_HEADROOM``, ``G_XON_HYST``,
``ECN_KMIN`` and ``ECN_KMAX`` take 0 to ``NUM_CELLS``. An alpha code takes 0 to
10 (alpha 1/128 to 8) or 15 (no limit). ``ECN_PMAX`` and ``ECN_SLOPE`` take 0
to 65535. ``ECN_CTRL`` is a bit mask. The use registers hold their counts in
the low 15 bits (12 bits in the reduced build). ``EGRESS_USED`` counts each
replica of a multicast packet, so lossless multicast can take it past
``NUM_CELLS``, and it then reads 32,767 (4,095) until the use is back in range.

The replica id registers count ids, from 0 to ``NUM_REPLICAS`` (8,192, or 1,024
in the reduced build, shown as NUM_REP in the table). ``MC_ID_POOL`` and
``MC_IDS_USED`` hold their count in bits 13:0. ``G_MC_IDS`` holds the group's
shared id limit in ``LIMIT`` (bits 13:0, reset ``NUM_REPLICAS``) and its id
headroom in ``HEADROOM`` (bits 29:16, reset 0). A write with a field above
``NUM_REPLICAS`` or any other bit set is refused. ``G_MC_IDS_USED`` is read-only
and shows the group's ids in the shared pool in ``SHARED`` (bits 13:0) and in
its id headroom in ``HEADROOM`` (bits 29:16). It is read like a statistic, with
one wait state. The interface document gives the rules the ids follow.

PFC settings
~~~~~~~~~~~~

===========================  ============  ======  ==========  ===========================================
Offset                       Name          Access  Reset       Description
===========================  ============  ======  ==========  ===========================================
0x0C00 + 4 x p (p 0-7)       LOSSLESS      RW      0x00        Lossless priorities of port p, bit i
0x0C20 + 4 x p               PFC_QUANTA    RW      0xFFFF      Pause quanta sent by port p
0x0C40 + 4 x p               PFC_REFRESH   RW      65,536      Pause refresh period of port p in cycles
0x0C60                       PFC_XOFF_LO   RO      live        ``pfc_xoff`` bits 31 to 0 (ports 0 to 3)
0x0C64                       PFC_XOFF_HI   RO      live        ``pfc_xoff`` bits 63 to 32 (ports 4 to 7)
===========================  ============  ======  ==========  ===========================================

A ``LOSSLESS`` write with more than four bits set in its low eight bits is
refused. ``LOSSLESS`` of port p marks both the ingress groups of port p that
request pause and the egress classes of port p that are lossless.
``PFC_QUANTA`` takes 0 to 65535 and ``PFC_REFRESH`` 1 to 16,777,215.

Scheduler tiers and aging
~~~~~~~~~~~~~~~~~~~~~~~~~

===========================  ==============  ======  ==========  =========================================
Offset                       Name            Access  Reset       Description
===========================  ==============  ======  ==========  =========================================
0x0500 + 4 x p (p 0-7)       STRICT_CLASSES  RW      0x00        Strict-priority classes of port p, bit c
0x0520 + 4 x p               GUAR_PERIOD     RW      65,536      Round period of port p in cycles
0x0600 + 4 x q (q 0-63)      GUAR_BYTES      RW      0           Guaranteed bytes of queue q per period
0x0700                       AGE_TICK        RW      384         Aging tick in cycles
0x0720 + 4 x c (c 0-7)       AGE_LIMIT       RW      0           Age limit of class c in ticks, 0 is off
===========================  ==============  ======  ==========  =========================================

``GUAR_PERIOD`` takes 1 to 16,777,215, ``GUAR_BYTES`` 0 to 16,777,215,
``AGE_TICK`` 64 to 65,535 and ``AGE_LIMIT`` 0 to 32,767. ``STRICT_CLASSES`` is
a bit mask.

Shapers
~~~~~~~

===========================  =============  ======  ==========  ==========================================
Offset                       Name           Access  Reset       Description
===========================  =============  ======  ==========  ==========================================
0x0300 + 8 x p (p 0-7)       P_SHAPE_RATE   RW      0           Rate of port p, 2^-16 bytes per cycle
0x0304 + 8 x p               P_SHAPE_BURST  RW      18,432      Bucket size of port p in bytes
0x0800 + 8 x q (q 0-63)      Q_SHAPE_RATE   RW      0           Rate of queue q, 2^-16 bytes per cycle
0x0804 + 8 x q               Q_SHAPE_BURST  RW      18,432      Bucket size of queue q in bytes
===========================  =============  ======  ==========  ==========================================

A rate takes 0 (unshaped) to 16,777,215 and a bucket size 1 to 1,048,575.

Per-queue counters
~~~~~~~~~~~~~~~~~~

Each queue q has eleven 48-bit counters in a 128-byte slot at 0x3000 + 128 x q.
Offsets +0x58 to +0x7C of each slot are unmapped.

======  ==================  ===================================================
Offset  Name                Counts
======  ==================  ===================================================
+0x00   Q_ENQ_PKTS          Packets admitted to the queue
+0x08   Q_ENQ_BYTES         Their bytes (``enq_len``)
+0x10   Q_MARK_PKTS         Admitted packets with an ECN mark
+0x18   Q_MARK_BYTES        Their bytes
+0x20   Q_DROP_BYTES        Bytes of every packet counted in the six below
+0x28   Q_DROP_THRESHOLD    Packets dropped by a threshold, an ECN drop or a
                            multicast drop (lack of replica ids)
+0x30   Q_DROP_LOSSLESS     Lossless packets dropped with full headroom, of
                            cells or of replica ids
+0x38   Q_DROP_STREAM       Packets dropped for a bad length,
                            ``enq_discard`` or the wrong enqueue lane, and
                            admitted packets that broke the stream rules later
+0x40   Q_DROP_PORT_DOWN    Packets to the queue while its port was down, and
                            packets removed from the queue by the port's drain
+0x48   Q_DROP_AGED         Aged packets removed from the queue
+0x50   Q_DROP_STORM        Packets dropped at admission or removed from the
                            queue because the queue was in a pause storm
======  ==================  ===================================================

A multicast replica counts in each of its queues, and a multicast packet
counts once in the queue of every port in its mask. A drop is counted on the
queue the packet was addressed to, so a packet with an empty mask or without a
first beat is counted only by the event counters. Each addressed queue counts a
dropped packet under one cause. A port that is disabled or outside the breakout
mode counts it as port down whatever else is wrong with the packet. The other
ports of a multicast packet count it as a stream drop for a bad length,
``enq_discard`` or the wrong lane, as a storm drop if their queue is in a pause
storm, and
otherwise under the threshold or lossless cause that dropped the packet. A
packet that fails after its decision counts as admitted at its decision and as
a stream drop when it fails, on every queue it was admitted to.

A packet removed from a queue by a maintenance pop is counted by what removed
it. A queue that is being drained (its port down, its queue in a pause storm or
a ``QUEUE_FLUSH`` pending) loses every packet to the drain, aged or not, and
the drain counts it as port down when the port is down, otherwise as a storm
drop when the queue is in a storm, and otherwise not at all. Aging counts a
head as aged only on a queue that is not being drained, so an aged head that
aging popped in the cycles before its port went down still counts as aged.
Packets already scheduled toward a port when it goes down are not counted.
Whether a packet that had not begun to leave when its port went down counts as
a port-down drop is therefore free.

A counter is read as two words, the low word at its offset and the high word at
offset + 4. A read of a low word takes exactly three wait states and latches the
high half in one holding register of the block, and the next read of any high
word, which takes none, returns the latched half. A counter counts up to
2^48 - 1 and wraps to zero, is cleared by reset only, and refuses writes.

A counter read returns every event whose report reached the counters by the
edge that ends its setup phase. That includes every packet whose first beat was
accepted in cycle t when the read's setup phase is in cycle t + 4 or later and
admission does not stall. Events land in small per-queue delta registers, and a
round-robin pass folds one row of a queue's counters per cycle into the counter
RAM, so a multicast packet that updates eight queues in one cycle loses nothing
(DR-5). A read takes the fold slot of its counter's row and adds the pending
delta. In the two-lane build both lanes' decisions and both halves' removals
of one cycle reach the counters together, so the rule above holds for both
lanes.

Pause-storm watchdog
~~~~~~~~~~~~~~~~~~~~

=======  ============  ======  ======  ============================================
Offset   Name          Access  Reset   Description
=======  ============  ======  ======  ============================================
0x1800   WD_TIMEOUT    RW      0       Cycles a paused lossless queue may hold
                                       packets without a pop, 0 turns the watchdog
                                       off
0x1804   WD_STATUS_LO  RO      live    Storm, bit q for queue q (0-31)
0x1808   WD_STATUS_HI  RO      live    Storm, bit q-32 for queue q (32-63)
0x180C   WD_RESTORE    RW      0       Cycles without pause that end a storm
=======  ============  ======  ======  ============================================

``WD_TIMEOUT`` and ``WD_RESTORE`` take 0 to 16,777,215 and are shadowed like
the thresholds. The watchdog uses a committed value from the second cycle after
the ``COMMIT`` access cycle. A timer already at or above a lowered timeout
fires in that cycle, and a timeout of 0 ends every storm in the third cycle
after the access cycle.

Each lossless class c of port p (c set in the live ``LOSSLESS[p]``) has a timer.
It counts the cycles in a row in which ``rx_pause`` bit p x 8 + c was high in the
cycle before, queue p x 8 + c holds a packet and the queue is not popped. In the
cycle after the ``WD_TIMEOUT``-th such cycle the queue is in a storm: its
``WD_STATUS`` bit is set and ``INT_STATUS.STORM`` is set by the rule for events.
With ``rx_pause`` high from cycle t and the queue holding packets that are not
popped, the bit is set from cycle t + ``WD_TIMEOUT`` + 1. In a storm the queue is
drained by maintenance pops like a flushed queue, and its new packets are
dropped at admission (``CNT_WD_DROP``) instead of using headroom, so the storm
does not back up into the ingress groups. The storm ends in the cycle after the
``WD_RESTORE``-th cycle in a row whose ``rx_pause`` bit of the cycle before was
low, so 0 and 1 both end it after the first such cycle. A class removed from
``LOSSLESS`` leaves the storm at once.

