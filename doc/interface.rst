Ludza-TM interface
==================

Ludza-TM is seen from outside through flat ports on one clock. The ingress pipeline takes free cell addresses from it and enqueues packet descriptors into it, each egress port receives read addresses from it against credits, and every address comes back through the release port once the cell has been read or discarded. This document states what can be seen at the ports and registers, fully enough to verify the block from it.

Widths depend on the build. The full build has 16,384 cells (14-bit pointers), the reduced build used for layout has 2,048 (11-bit pointers). The two-lane build for a 400 Gb/s port group doubles the enqueue, allocation, release and read-address ports, and its differences are gathered in the section Two-lane build. Everything else holds for both builds.

Clock and reset
---------------

Everything runs on ``clk`` (384 MHz). ``rst_n`` is synchronous and active low. APB uses the same clock and reset.

After ``rst_n`` rises the block clears its release-count RAM, one entry per cycle, so ``init_done`` rises ``NUM_CELLS`` cycles later, give or take one. ``alloc_valid`` may rise with ``init_done`` and ``enq_ready`` one cycle after it. Until then ``alloc_valid`` and ``enq_ready`` stay low, every ``rel_valid`` and every ``egr_credit`` pulse is ignored and counted (release-before-init and credit-before-init counters), and APB works normally. No port accepts a transfer while ``rst_n`` is low.

A reset of Ludza-TM voids every pointer and credit held outside it. The ingress side must drop the pointers it holds and any packet it is sending, and the egress side must discard its entries without returning their addresses or credits (DR-8). After ``init_done`` all ports are disabled, the breakout mode is 2x100G, every credit counter is back at its programmed depth and every queue is empty.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, synchronous active-low reset
   * - ``alloc_valid``
     - out
     - 1
     - a free cell address is offered
   * - ``alloc_ready``
     - in
     - 1
     - the ingress side takes it
   * - ``alloc_cell``
     - out
     - CELL_W
     - the offered address
   * - ``enq_valid``, ``enq_ready``
     - in, out
     - 1
     - one enqueue beat, one per cell
   * - ``enq_cell``
     - in
     - CELL_W
     - the cell of this beat
   * - ``enq_sop``, ``enq_eop``
     - in
     - 1
     - first and last beat of a packet
   * - ``enq_len``
     - in
     - 14
     - packet length in bytes, first beat only
   * - ``enq_src_port``, ``enq_pri``
     - in
     - 3, 3
     - ingress port and priority group, first beat only
   * - ``enq_tc``
     - in
     - 3
     - traffic class, first beat only
   * - ``enq_port_mask``
     - in
     - 8
     - egress ports, one bit for unicast, first beat only
   * - ``enq_ect``
     - in
     - 1
     - ECN-capable, first beat only
   * - ``enq_discard``
     - in
     - 1
     - drop this packet, first beat only
   * - ``egr_valid``
     - out
     - 8
     - one-hot: a read address for this egress port
   * - ``egr_cell``
     - out
     - CELL_W
     - cell to read
   * - ``egr_sop``, ``egr_eop``
     - out
     - 1
     - first and last cell of the packet
   * - ``egr_len``
     - out
     - 14
     - packet length in bytes, on every cell
   * - ``egr_tc``
     - out
     - 3
     - traffic class (queue = port x 8 + class)
   * - ``egr_ce``
     - out
     - 1
     - congestion experienced mark
   * - ``egr_tag``
     - out
     - 11
     - release tag, returned with the address
   * - ``egr_credit``
     - in
     - 8
     - one pulse returns one cell entry of that port
   * - ``rel_valid``
     - in
     - 1
     - an address comes back, always accepted
   * - ``rel_cell``, ``rel_tag``
     - in
     - CELL_W, 11
     - the address and the tag it was sent with
   * - ``pfc_xoff``
     - out
     - 64
     - XOFF level, bit port x 8 + priority
   * - ``pfc_send``
     - out
     - 8
     - per port, send a pause frame now
   * - ``pfc_quanta``
     - out
     - 128
     - per port, 16-bit pause quanta
   * - ``rx_pause``
     - in
     - 64
     - received pause level, bit port x 8 + class
   * - ``psel`` ... ``pslverr``
     - 
     - 
     - APB4 slave, 16-bit address, 32-bit data
   * - ``irq``
     - out
     - 1
     - level, OR of the enabled status bits
   * - ``init_done``
     - out
     - 1
     - initialisation finished

The release tag has five fields, most significant first: ``mcast`` (1 bit), ``rcount_m1`` (3 bits, replica count minus one), ``src_port`` (3), ``pri`` (3) and ``resv`` (1, the cell was charged as reserved on the ingress side). The egress side treats the tag as opaque and returns it unchanged.

Allocation
----------

``alloc_valid`` and ``alloc_ready`` form a valid/ready handshake. One address moves in each cycle in which both are high, and the offered address stays stable while ``alloc_valid`` is high and ``alloc_ready`` low. An address handed out belongs to the ingress side until it is enqueued in a beat. ``alloc_valid`` is low when no free address is left, and a sticky exhaustion status bit is set.

The free cell count register counts every address that is free, including those waiting in the allocation prefetch. A released address counts again from about three cycles after its release. So at every quiet point the free count, the addresses held by the ingress side, the cells of queued packets and the addresses held by the egress side add up to ``NUM_CELLS``.

Enqueue
-------

A packet is one beat per cell, its beats back to back in order, although ``enq_valid`` may drop between beats. The first beat carries ``enq_sop``, the last ``enq_eop``, and a single-cell packet carries both. The packet fields are sampled on the first beat only. A packet of ``len`` bytes must have exactly ceil(len / 256) beats. The unicast queue is ``port x 8 + enq_tc``, where ``port`` is the single bit set in ``enq_port_mask``, and the ingress priority group is (``enq_src_port``, ``enq_pri``).

``enq_valid`` and ``enq_ready`` form a valid/ready handshake, and a beat offered with ``enq_ready`` low stays offered, unchanged, until it is taken. Before ``init_done`` no beat is taken and the ingress side may withdraw one.

A unicast packet whose last beat is accepted in cycle t is appended to its queue in cycle t + 5 while admission does not stall.

``enq_ready`` is high in every cycle in steady state. It falls only while the internal frees of dropped cells are held back by the maintenance walker's share of the internal release port (at most one cycle in eight), or while the cells of a failed packet wait to be handed to the maintenance walker. The walker takes failed packets in turn with the flushed, aged and port-down packets ahead of them, so the second case lasts as long as the walker needs for the cells ahead. With multicast cells among them, each of those can take up to the bound of the multicast hold (see Queue flush and port down).

Each packet gets one decision, made at its first beat. The first rule that applies wins.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Case
     - Event counter
     - Outcome
   * - length 0 or over 9,216 bytes
     - bad length
     - dropped
   * - empty port mask
     - empty mask
     - dropped
   * - no port of the mask enabled and inside the breakout mode
     - port down
     - dropped
   * - ``enq_discard``
     - discard
     - dropped
   * - every remaining port's queue (port x 8 + ``enq_tc``) in a pause storm
     - watchdog drop
     - dropped
   * - lossy packet that fails a shared-pool check (for a multicast packet, its group check)
     - threshold
     - dropped
   * - lossless packet that fails its group's shared check and does not fit in the group's headroom
     - lossless drop
     - dropped
   * - lossy unicast packet, not ECN-capable, on its queue's ECN ramp with ECN drop enabled, and the draw falls below the ramp's probability
     - ECN drop
     - dropped
   * - multicast packet none of whose replicas passes its queue check
     - threshold
     - dropped
   * - lossy multicast packet each of whose replicas that pass their queue checks is dropped on its own queue's ECN ramp
     - ECN drop
     - dropped
   * - lossy multicast packet keeping two or more replicas, without room for their replica ids in its group
     - multicast
     - dropped
   * - lossless multicast packet without room for its replica ids in its group's shared ids or id headroom
     - lossless drop
     - dropped
   * - multicast packet keeping two or more replicas, with fewer free replica ids in the block than replicas
     - multicast
     - dropped
   * - otherwise
     - admitted, and ECN mark if marked
     - charged and queued

Ports that are disabled or outside the breakout mode leave a multicast mask first, and so do ports whose queue is in a pause storm, before the threshold rules. A packet that reaches the storm rule and loses at least one port to it also counts as a watchdog drop. A decision in cycle D takes the pause-storm state that the watchdog holds in cycle D - 1. A mask that disabled ports leave with one port is a unicast packet to that port. A mask that a pause storm leaves with one port is handled as a multicast packet with one replica (see Multicast). Multicast is described in its own section below.

A dropped packet is never charged. Its cells are freed as its beats arrive, up to its last beat or the next first beat, and its beat count is not checked.

Errors in the stream are handled as follows. Each sets its sticky error status bit and counts once.

* A beat without ``enq_sop`` while no packet is open: its cell is freed (no sop).
* A beat with ``enq_sop`` while an admitted packet is open: the open packet fails (sop inside), and the new beat starts a new packet normally. A dropped packet that is ended by a first beat raises no event.
* The ceil(len / 256)-th beat must carry ``enq_eop``. A beat with ``enq_eop`` before that count, or that beat without ``enq_eop``, fails the packet at that beat, and that beat's cell belongs to the failed packet (cell count). Later beats without ``enq_sop`` then fall under the first rule.

The admitted counter counts every packet admitted at its first beat, including one that fails later, so a single-beat packet whose length needs more cells counts both as admitted and as a cell-count error. A packet that fails at its own first beat (a single beat whose length needs more cells, or the first beat of a one-cell packet without ``enq_eop``) is reported as failed on its queues like any other failure, but it is never charged: its cell is freed like a dropped beat, it is not reported to the PFC generator and it takes no replica ids.

A packet that fails after it was admitted is never queued. All its cells are freed internally, about one cell every two cycles while the internal release port is otherwise idle, and its whole charge is reversed in one step (DR-6). The reversal is by cell total with the departure rules below, so counters that departures changed while the packet was arriving never underflow. For example, a 36-cell packet charged to headroom fails at its last beat after 20 older cells of its group were released and took headroom from 36 to 16; the reversal takes 16 from headroom and the other 20 from shared.

Accounting
----------

Two views of occupancy are kept, both readable through APB.

* The egress view counts cells per queue, as reserved and shared. An admitted packet is charged to its queue at its decision and leaves it when it is popped by the scheduler. A pop takes the packet's cells from shared first, then from reserved, so a queue's reserved minimum is restored whatever order its cells leave in.
* The ingress view counts cells per priority group (source port and priority), as reserved, shared and headroom. An admitted packet is charged at its decision. Each returned cell leaves its group when it is released: a cell whose tag has ``resv`` set leaves reserved, any other leaves headroom first, then shared.

At every quiet point each counter equals the sum recomputed from the packets in the queues and the cells not yet returned. When a departure (pop, release or reversal) and a charge of the same queue or group land in one cycle, the departure is split, shared first or headroom first, on the counts before the charge. A replica id given back in the cycle of an id charge of its group is split the same way.

Admission thresholds
--------------------

Each packet is decided once, at its first beat. A decision in cycle D sees the charges and reversals of every decision before it, the pops of cycles up to D - 2 and the releases on ``rel_valid`` of cycles up to D - 5. A pop in cycle x lands in the counts in cycle x + 1, and a release on ``rel_valid`` in cycle r in cycle r + 4. With nothing stalling, a first beat accepted in cycle t is decided in cycle t + 3, so it sees the pops up to t + 1 and the releases up to t - 2. The settings come from the live register set (see Shadow registers and commit in the register section).

A packet of n cells to queue q from group g is first split. Its reserved part is r = min(n, max(0, ``Q_MIN[q]`` - q_resv)) cells, where q_resv is the queue's reserved count, and the other s = n - r cells are shared. A packet with s = 0 is admitted with no further check.

The shared cells are checked against two pools. The egress pool has the size ``EGRESS_POOL``, its use E is the sum of the shared counts of all queues, and its free count is F_e = max(0, ``EGRESS_POOL`` - E). The ingress pool has the size ``INGRESS_POOL``, its use I is the sum of the shared counts of all groups, and F_i = max(0, ``INGRESS_POOL`` - I). A dynamic limit is alpha times the pool's free count, where the alpha code c from 0 to 10 gives alpha = 2^(c-7), from 1/128 to 8. The limit is (F << c) >> 7, rounded down to a whole cell. Code 15 sets no limit.

* Queue check: q_shared + s <= limit(``Q_ALPHA[q]``, F_e) and s <= F_e.
* Group check: g_shared + s <= limit(``G_ALPHA[g]``, F_i) and s <= F_i.

For a decision in cycle D, the free count that sets a dynamic limit still counts as used the shared cells of pops in cycle D - 2, of reversals in cycle D - 1 and of releases on ``rel_valid`` in cycle D - 5, so a limit can be lower than the exact one by the alpha-scaled number of those cells. The free-count checks of unicast packets use exact counts. Those of multicast packets use F_e', the egress free count without the departures of the decision's own cycle, the count the dynamic limits use (see Multicast).

A packet is lossless when its priority is set in ``LOSSLESS`` of its ingress port, and lossless packets skip the queue check. Lossy admission therefore never takes E past ``EGRESS_POOL``, while lossless packets can, and lossless multicast, which is charged once to each kept queue, can take E past ``NUM_CELLS``. ``EGRESS_USED`` then reads its largest value (32,767, or 4,095 in the reduced build) until E is back in range. Every egress free count is zero whenever E is that large, so the decisions are those of the exact E.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - Queue check
     - Group check
     - Lossy packet
     - Lossless packet
   * - fails
     - any
     - dropped (threshold)
     - not made
   * - passes
     - passes
     - admitted, s cells shared
     - admitted, s cells shared
   * - passes
     - fails
     - dropped (threshold)
     - admitted into headroom if g_headroom + s <= ``G_HEADROOM[g]``, otherwise dropped (lossless drop)

The charge lands in both views at the decision. The queue gets r reserved and s shared cells, also for a packet that goes to headroom. The group gets r reserved cells, and s shared or, for a packet that goes to headroom, s headroom cells. The descriptor records r, and the first r cells of the packet carry ``resv`` in their tags.

After reset every alpha code is 15, and minimums, headroom and the lossless masks are zero, so only the pools limit a packet. ``EGRESS_POOL`` holds ``NUM_CELLS``, and ``INGRESS_POOL`` holds the largest size the buffer partition below allows for these settings and an ingress side that holds up to 32 addresses. With such an ingress side the allocation port cannot run dry under reset settings.

Buffer partition
~~~~~~~~~~~~~~~~

Every admitted cell is held by the ingress view from its decision until its release, so the cells in use are bounded by the ingress view alone. The egress view counts the same cells again, and lossless packets never meet its check, so the egress pool takes no part in the partition. The buffer is partitioned by software, and the partition must satisfy

   sum(``Q_MIN``) + ``INGRESS_POOL`` + sum(``G_HEADROOM``) + in flight <= ``NUM_CELLS``

while ``EGRESS_POOL`` may be set anywhere from 0 to ``NUM_CELLS``. It only limits lossy packets. The in-flight term counts the cells that are allocated but held by no view, and the reserved cells that a pop has already given back to their queue's minimum:

   in flight = A + 9 + F + T

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Term
     - Cells
     - Largest value
   * - A
     - Addresses the ingress side holds before sending them in a beat, counting the one it is taking. The charge of an admitted packet covers its later cells from its first beat on, so this counts them twice, which is safe.
     - as the ingress side is built
   * - 9
     - Four beats accepted and not yet decided (two in the input skid, one in each of the first two stages), and five cells of dropped beats on their way to the free list (two in admission's drop hand-off, one at the internal release port, two in the release-count pipeline).
     - 9
   * - F
     - Cells already linked by packets that failed after their decision (see Enqueue). Their charge is reversed at the failure, and the maintenance walker frees them about one every two cycles. Up to 36 per failed packet and up to twelve packets at once (two in admission's hand-off, one held by the dequeue engine, eight in the maintenance work queue, one being walked).
     - 432, or 0 for a stream without errors
   * - T
     - Cells whose tag has ``resv`` set, popped from their queue and not yet released. The pop restores the queue's reserved room at once, while the ingress view keeps the cell as reserved until its release. Per enabled port: the picked cells not yet emitted (at most 39, 38 or 37 in 2x100G, 4x50G and 8x25G), plus the cells the egress side holds between ``egr_valid`` and their release. Further, 3 released cells on each of the two release ports not yet taken off the counts, and up to nine flushed, aged, storm or port-down packets of 36 cells queued for the maintenance walker.
     - 0 when every ``Q_MIN`` is 0

The allocation prefetch is not part of the term, because the cells in it are free and offered. ``alloc_valid`` falls only when the free count is zero. While the inequality holds with the settings under which the cells in use were charged, at least one address is free whenever the ingress side asks for one, so ``alloc_valid`` never falls and admission drops instead, and a lossless packet within its headroom is never dropped for lack of cells. For example, in 8x25G with no queue minimums, an ingress side that holds at most 32 addresses and a stream without errors, the term is 41 cells, and with 9,072 cells of headroom the ingress pool can take 16,384 - 9,072 - 41 = 7,271 cells.

The reset value of ``INGRESS_POOL`` follows the same rule. With every ``Q_MIN`` and ``G_HEADROOM`` at zero, T is 0, and we take A = 32 as in the example and F at its largest, because the stream after reset is not known. The term is then 32 + 9 + 432 = 473 cells, and ``INGRESS_POOL`` resets to ``NUM_CELLS`` - 473, which is 15,911 cells in the full build and 1,575 in the reduced build. An ingress side that holds more than 32 addresses must lower ``INGRESS_POOL`` by the difference before it sends traffic.

ECN marking
-----------

Each queue has a marking ramp, set by ``ECN_KMIN``, ``ECN_KMAX``, ``ECN_PMAX`` and ``ECN_SLOPE`` and switched on by ``ECN_CTRL``. A unicast packet takes the ramp of its queue, and each replica of a multicast packet the ramp of its own queue. Take o as the queue's cell count (reserved plus shared) seen by the decision, without the packet itself. The marking probability P, in units of 1/65536, is

* 0 for o < ``ECN_KMIN``,
* 65536 (always) for o >= ``ECN_KMIN`` and o >= ``ECN_KMAX``,
* min((o - ``ECN_KMIN``) x ``ECN_SLOPE``, ``ECN_PMAX``) for ``ECN_KMIN`` <= o < ``ECN_KMAX``.

Software sets ``ECN_SLOPE`` to ``ECN_PMAX`` / (``ECN_KMAX`` - ``ECN_KMIN``), rounded, so the probability rises linearly from 0 at the minimum to ``ECN_PMAX`` at the maximum. The block has no divider. A ramp whose ``ECN_KMAX`` is at or below its ``ECN_KMIN`` is a step at ``ECN_KMIN``: P is 0 below it and 65536 at and above it, whatever ``ECN_PMAX`` and ``ECN_SLOPE`` hold. For example, with ``ECN_KMIN`` = 100 and ``ECN_KMAX`` = 40, a packet is never marked at o = 99 and always at o = 100.

The draws come from eight 16-bit maximal-length LFSRs, one per egress port, which step once per cycle from reset as x -> (x >> 1) XOR (x[0] ? 0xB400 : 0). The LFSR of port 0 holds 0x0001 while ``rst_n`` is low, and the LFSR of port p runs 8,192 x p steps of the same sequence ahead of it (reset values 0x0001, 0xE27B, 0x718C, 0x1AA2, 0x0362, 0x312F, 0x2D25 and 0x5FA2 for ports 0 to 7). A unicast packet to port p, and the replica on port p of a multicast packet, take the value of port p's LFSR in the packet's decision cycle as their draw, uniform over 1 to 65535. The replicas of one packet thus draw at points of the sequence that are multiples of 8,192 steps apart, far enough that the marks of two replicas of one packet occur together as often as independent draws would give.

An admitted packet or replica that is ECN-capable (``enq_ect``), in a queue with ``ECN_CTRL.ENABLE`` set, is marked when its draw is below P. ``egr_ce`` is then set on every cell of that packet or replica only, and the per-queue mark counters of its queue count it. A lossy packet or replica that is not ECN-capable, in a queue with ``ECN_CTRL.DROP`` set, is dropped when its draw is below P. o is the queue's count in the cycle in which the first beat enters admission's first stage, which is D - 2 for a decision in cycle D when nothing stalls (t + 1 for a first beat accepted in t). It then includes the charges and reversals of decisions up to D - 3 and the pops up to D - 4. While admission stalls, o stays as it was when the beat entered the first stage, and only the draw is taken in the decision cycle. Because each packet's draw decides, the ramp is checked statistically: over many decisions at a steady o, the fraction of marked or dropped packets of a queue converges to (P - 1) / 65535 for P >= 1, and is 0 for P = 0.

The ECN mark counter (``CNT_ECN_MARK``) counts a packet once when it, or at least one of its kept replicas, is marked. The ECN drop counter (``CNT_ECN_DROP``) counts a unicast packet dropped on its ramp, and a multicast packet only when it is dropped whole by the rule of the decision table. A replica dropped on its ramp while others of the packet are kept counts only in its queue's ``Q_DROP_THRESHOLD``.

Priority flow control
---------------------

Every priority group (ingress port, priority) has an XOFF state, which is reset to XON. It is evaluated on every packet admitted to the group, in its decision cycle, with the counts after its charge, and by a scan that visits each group once every 64 cycles. With L the group's dynamic shared limit (no limit for code 15):

* XOFF while g_headroom > 0, or while g_shared > 0 and g_shared >= L, or while h_g > 0, or while i_g > 0 and room_g < 8;
* XON when g_headroom = 0, h_g = 0, either g_shared = 0 or g_shared + ``G_XON_HYST[g]`` < L, and either i_g = 0 or room_g >= 16;
* otherwise the state is kept.

Here h_g, i_g and room_g are the group's replica id counts (see Replica ids). An empty group therefore always returns to XON, even when its limit is below its hysteresis (SR-1). The id terms pause a group once its shared ids have no room for one more packet to eight ports and release it when there is room for two. Only priorities set in ``LOSSLESS`` of the port request pause.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Meaning
   * - ``pfc_xoff[8p+i]``
     - Level: group (p, i) is in XOFF and priority i is lossless on port p.
   * - ``pfc_send[p]``
     - One-cycle pulse: the MAC of port p sends one PFC frame now. It pulses when the port's 8-bit ``pfc_xoff`` vector differs from the vector of the port's last pulse, and, while the vector is not zero, ``PFC_REFRESH[p]`` cycles after the last pulse and after a commit that changes ``PFC_QUANTA[p]`` or ``PFC_REFRESH[p]``.
   * - ``pfc_quanta[16p+15:16p]``
     - ``PFC_QUANTA[p]``. The frame carries this quanta for every priority whose ``pfc_xoff`` bit is set and zero (XON) for the others.

A packet whose charge puts its group into XOFF raises the ``pfc_xoff`` bit, with a ``pfc_send`` pulse, at most 8 cycles after its first beat is accepted, when admission does not stall. A group that meets the XON rule without an arrival returns to XON within 72 cycles. Software must set ``PFC_REFRESH`` below the time the partner's pause timer takes to run out at the port's speed for the ``PFC_QUANTA`` committed with it.

The partner keeps the quanta of the last frame it received, so a commit that changes ``PFC_QUANTA[p]`` or ``PFC_REFRESH[p]``, or both, sends a frame at once while port p's ``pfc_xoff`` vector is not zero. The ``pfc_send[p]`` pulse comes exactly two cycles after the access cycle of the ``COMMIT`` write, ``pfc_quanta`` shows the new quanta from that same cycle, and the port's refresh period restarts from the pulse. For example, with the access cycle at t, the frame goes out at t + 2 and, while the vector stays the same, the next one at t + 2 + ``PFC_REFRESH[p]``. ``pfc_send`` and ``pfc_quanta`` follow a commit from the second cycle after its access cycle, so a refresh due in the cycle after the access cycle follows the old period. A commit that writes back the values already live, or changes them while the port's vector is zero, sends no frame of its own. So every committed pair that meets the rule above keeps the partner paused, whatever the order of the writes before the commit.

The headroom that a lossless group needs is given in the specification, with the cable lengths it covers.

Read address and credits
------------------------

The breakout mode assigns cycles to egress ports in a fixed sequence: ports 0, 1 in 2x100G, ports 0 to 3 in 4x50G and ports 0 to 7 in 8x25G, one port per cycle, repeating. A cell for port p leaves only in a cycle of p, so ``egr_valid`` is one-hot and at most one address leaves per cycle in all.

Each port has a credit depth (register, reset 16 cells), the size of its egress FIFO. The block counts cells outstanding per port: one more per emitted cell, one less per ``egr_credit`` pulse. A cell leaves only while fewer than the depth are outstanding. A credit pulse in cycle c does not let a cell leave in cycle c. A multicast cell also waits while the multicast hold is up (see Queue flush and port down). A credit pulse with nothing outstanding is ignored and sets the credit-over error status. Credits are never reset by port down (DR-9), only by ``rst_n``.

A packet's cells leave in order, one per slot of its port, from ``egr_sop`` to ``egr_eop``. Cells of different packets of one port never interleave. ``egr_len`` is the packet length on every cell, ``egr_ce`` the ECN mark and ``egr_tag`` the tag to return. Packets of one queue leave in the order they were enqueued.

With back-to-back single-cell packets on every active port and enough credit, one cell leaves every cycle, and one packet is enqueued every cycle, in each breakout mode.

Scheduling
----------

Each slot of a port makes one decision over the port's eight queues. A queue is eligible while it holds a packet not yet picked, its class is not paused by ``rx_pause``, its port is enabled, neither its own shaper nor its port's shaper is negative, and it is not being flushed. An eligible queue is picked by the first tier that has one:

1. Strict priority. Classes set in ``STRICT_CLASSES[p]`` are served before every other tier, the highest class first.
2. Guaranteed rate. A queue that is not strict, has a non-zero ``GUAR_BYTES`` and has guarantee left in the current period is served round robin.
3. Deficit weighted round robin over the other eligible queues that are not strict, which share the excess.

Each port counts its own round period of ``GUAR_PERIOD[p]`` cycles, restarted by a commit. At the start of every period each queue's guarantee is set to ``GUAR_BYTES[q]`` plus its overdraft, if it has one, so unused guarantee is not carried over and an overdraft is. A queue has guarantee left while this credit is above zero.

Each queue has a weight from 1 to 128, and the DWRR quantum is programmed in bytes per weight unit, 18,432 at least. A round is split into 128 sub-rounds. A queue of weight w takes part in w of them, spread evenly, and gets one quantum in each, and its deficit carries over. So a heavy queue is served in short turns, and a queue that empties during its turn does not lose its share.

A packet's length is charged when its pop returns it, by the tier that picked it (DR-11): a strict pick charges only the shapers, a guaranteed pick the guarantee and the shapers, and a DWRR pick the deficit and the shapers. Under overload each queue's delivered bytes are within 2% of its guarantee plus its weighted share of the excess, over 50 rounds.

Shapers
~~~~~~~

Every queue and every port has a token bucket. The bucket gains ``RATE`` / 65536 bytes per cycle up to ``BURST`` bytes, loses a packet's length when the packet's pop returns, and may go negative. The queue, or every queue of the port, is held back while its bucket is negative. A ``RATE`` of 0 leaves the queue or port unshaped. Every commit refills each bucket to its ``BURST``.

One unit of ``RATE`` is 2^-16 bytes per cycle, 46.875 kb/s at 384 MHz, so ``RATE`` = round(bits per second / 46,875). 10 Mb/s is 213 (0.16% low) and 200 Gb/s is 4,266,667. A shaped queue with a backlog that no other tier holds back sends ``BURST`` + ``RATE`` x T / 65536 bytes in T cycles, give or take one maximum packet.

``rx_pause`` is sampled once into a register, and from the next cycle no new packet of a paused class is picked. Packets already picked still leave, because cells of different classes share the port's descriptor FIFO in order. A pick is only made while the port's committed cells (picked and not yet emitted, the frame in progress included) are fewer than 4, 3 or 2 in 2x100G, 4x50G and 8x25G. So the frames of a class that leave after its pause were all picked before it, and add up to fewer than that limit plus one frame: with jumbo frames, the frame in progress and one more (DR-12). That fits in the two maximum frames that headroom allows for the block's own response.

Multicast
---------

A packet whose ``enq_port_mask`` has two or more bits set is multicast. Admission first takes out of the mask every port that is disabled or outside the breakout mode. A packet with no port left is dropped, and a packet with one port left is a unicast packet to that port, with its queue minimum and ECN ramp. Then every port whose queue is in a pause storm leaves the mask. A packet that this leaves with one port stays multicast and goes through the rules below with one candidate.

The packet is checked once for its ingress group with all of its n cells shared, because a multicast packet never uses queue minimums or reserved cells (DR-1). The outcomes are those of a unicast packet: a lossy packet that fails the group check is dropped (threshold), and a lossless one goes to headroom or is dropped (lossless drop). Each remaining port p then has a candidate replica in queue p x 8 + ``enq_tc``, which is decided in three steps.

1. Queue check. A lossy packet's replica passes when its queue's check passes for n shared cells (q_shared + n <= limit(``Q_ALPHA[q]``, F_e') and n <= F_e', each queue judged on its own counts). Every replica of a lossless packet passes.
2. ECN. Each replica that passed takes its own queue's ramp with its own draw (see ECN marking). An ECN-capable replica may be marked. A replica of a lossy packet that is not ECN-capable is dropped when its queue has ``ECN_CTRL.DROP`` set and its draw falls below P.
3. Egress pool. A lossless packet keeps every replica left. A lossy packet keeps the replicas left in port order, lowest port first, as long as they fit in the egress pool together: the k-th of them is kept when k x n <= F_e', so with m replicas left it keeps min(m, floor(F_e' / n)) of them and its charge of R x n cells never exceeds the free count.

F_e' is max(0, ``EGRESS_POOL`` - E'). For a decision in cycle D, E' is the egress use that the decision would see by the rules of Admission thresholds, except that the shared cells of a reversal in cycle D - 1 and of pops in cycle D - 2 still count as used. F_e' can only keep fewer replicas than an exact count would.

For example, a lossy 4-cell packet to ports 1, 2, 5 and 6 with F_e' = 10, where the queue of port 2 fails its check and the replica on port 5 is dropped on its ramp, has replicas on ports 1 and 6 left and keeps both (8 cells), while the queues of ports 2 and 5 each count a drop in ``Q_DROP_THRESHOLD``. With F_e' = 7 it keeps only port 1, and the queue of port 6 counts a drop too.

With R replicas kept:

* R = 0: the packet is dropped, as a threshold drop when no replica passed its queue check, and as an ECN drop otherwise.
* R = 1: the packet is queued as a unicast packet to that queue, with all its cells shared, ``mcast`` clear in its tags and the replica's own mark.
* R >= 2: the packet needs R replica ids, charged to its group by the rules below. A lossy packet whose group has no room for them is dropped and counted as a multicast drop (``CNT_MCAST``, ``INT_STATUS.MCAST``), and a lossless one is dropped and counted as a lossless drop (``CNT_LOSSLESS_DROP``).

An admitted multicast packet is charged once to its group (n cells, shared or headroom), n shared cells to each kept queue and R x n cells to the egress pool. Every port of the mask counts once in the per-queue counters: a kept replica as admitted (and marked, if it is), and a replica that failed its queue check, was dropped on its ramp or did not fit in the egress pool as a threshold drop of its queue. Each kept replica carries its own mark to the egress side, on ``egr_ce`` of its cells.

The replicas wait in a FIFO of ``NUM_REPLICAS`` / 2 multicast packets (4,096, or 512 in the reduced build) and are appended to their queues in port order, lowest port first, one per cycle, in cycles without a unicast append, so they can follow unicast packets that arrived later on the same queue; queue order is append order. Every packet in the FIFO holds at least two replica ids, except the one being appended, which holds at least one, so the FIFO cannot fill before the ids run out and only the id rules below decide admission (SR-4). Replication never holds ``enq_ready`` low. Each replica leaves from its queue like a unicast packet, on every cell with ``mcast`` set and ``rcount_m1`` = R - 1 in its tag. The egress side returns every cell of every replica, and a cell is freed, and leaves its group, at its R-th release. A replica that is flushed, aged or removed by port down is released internally, cell by cell, with the same tag, so a packet whose last port goes down mid-replication is freed exactly once.

A port is not drained while the replicator still holds a replica for it.

Replica ids
~~~~~~~~~~~

The block has ``NUM_REPLICAS`` replica ids (8,192, or 1,024 in the reduced build). A multicast packet with R >= 2 kept replicas takes R of them at its decision, and each replica gives its id back when it is popped from its queue by a pick, a flush, aging, a pause storm or port down. A packet that fails after its decision gives all R back at once. Ids are accounted per priority group the way cells are (SR-3). For group g, take

* i_g, the ids of g charged to the shared id pool (``G_MC_IDS_USED.SHARED``), and h_g, the ids of g charged to its id headroom (``G_MC_IDS_USED.HEADROOM``);
* U, the shared ids of all groups (``MC_IDS_USED``);
* room_g = min(``G_MC_IDS.LIMIT[g]`` - i_g, ``MC_ID_POOL`` - U), taken as 0 when negative.

A packet of group g that needs R ids is charged to the shared id pool (i_g and U grow by R) when R <= room_g. Otherwise a lossless packet is charged to the group's id headroom (h_g grows by R) when h_g + R <= ``G_MC_IDS.HEADROOM[g]``. Otherwise the packet is dropped by the rule above. After the group rules, it is also dropped as a multicast drop, lossless or not, when fewer than R ids are free in the block, which can only happen when the partition below is broken. A returned id leaves the group's id headroom first and then its shared count, so the headroom is restored first.

A decision sees the id charges of every decision before it and the ids given back by packets that failed before it. A packet that fails at the first beat of the next packet (sop inside) gives its ids back only after that next packet's decision. A decision in cycle D sees the ids given back by pops up to cycle D - 3 (up to t for a first beat accepted in t when nothing stalls) and counts those of D - 2 and D - 1 as held, so a packet can go to headroom, or be dropped, where an exact count would have taken it into the shared id pool.

Ids take part in the XOFF rule of the packet's group (see Priority flow control), so a lossless group that sends multicast is paused before its shared ids run out, and its id headroom takes the packets of the round trip. The ids are partitioned by software:

   ``MC_ID_POOL`` + sum over the lossless groups of ``G_MC_IDS.HEADROOM`` <= ``NUM_REPLICAS``

While it holds, a lossless multicast packet within its id headroom is never dropped for lack of ids. A lossless group needs id headroom for the multicast packets that can arrive during its pause round trip times the replicas each takes, at most eight. The specification gives the sizing. The reset values (``MC_ID_POOL`` and every ``G_MC_IDS.LIMIT`` at ``NUM_REPLICAS``, every id headroom 0) leave lossy multicast limited only by the free ids.

Aging
-----

A timestamp counter advances once every ``AGE_TICK`` cycles, and every packet is stamped with it at its decision. A packet at the head of queue q of class c is aged when (now - stamp) mod 65536 > ``AGE_LIMIT[c]`` ticks, with ``AGE_LIMIT`` 0 turning aging off for the class. An aged head is removed by the block: popped, its cells freed internally, and counted by the aged counter. It never leaves on the egress side after that. A packet is never removed before it has been queued for ``AGE_LIMIT[c]`` x ``AGE_TICK`` cycles, and an aged head is removed within 512 cycles unless the scheduler picks it first, in which case it leaves normally. That bound holds for one aged queue of a port at a time, because a port takes one maintenance pop in eight of its slots, shared round robin among its aged and flushed queues, so in 8x25G eight classes of one port aged together are removed 64 cycles apart. While the maintenance walker frees multicast cells under the multicast hold (see Queue flush and port down), an aged head can wait longer for room in its work queue, so the 512-cycle bound does not hold then. A head that the scheduler has just picked is never aged in its place, so aging never removes the packet behind it (DR-3). Aging works the same on paused queues. On a port that is down, or a queue in a pause storm or being flushed, the drain removes the packets, aged or not, and counts them by its own cause (see the register document, Per-queue counters).

Release
-------

Every address handed out on ``egr_cell`` must come back once on ``rel_valid``, ``rel_cell``, ``rel_tag``, whether the cell was read or discarded. A release is always accepted, at most one per cycle, and in any order. An address released in cycle t can be offered on the allocation port again from cycle t + 4.

Queue flush and port down
-------------------------

A queue flush is an APB command with the queue number. The queue's packets are popped by the block itself and their cells released internally, and the flush done bit of the queue returns to 1 when the queue is empty and every cell of the removed packets has been released. A cell that replicas in other queues or on the egress side still hold is freed later, at its last release, and the last cell released by the flush can still be waiting for the release counts (see the bound below). A packet already scheduled toward the egress side before the flush still leaves normally. During a flush or the drain of a queue in a pause storm, the other queues of the port keep their rate up to seven eighths of the port's slots, because maintenance pops take at most one slot in eight (DR-4). That is above the 64-byte line rate, which needs 77.5% of the slots.

A multicast replica removed by a flush, aging, a pause storm or port down releases each cell with its count, and such a release can only go in a cycle in which the egress side returns no multicast address. If it has waited for 16 such returns, the block stops sending multicast cells on every port until the release is taken (the multicast hold). In that time ``egr_valid`` stays low in the slots of every port whose next cell has ``mcast`` set in its tag, also in mid-packet, while unicast cells keep leaving. Each such release is taken within 24 + M cycles after the maintenance walker hands it to the cell pool, which takes one at a time, and the hold lasts at most M + 8 cycles. M counts the multicast addresses sent on ``egr_cell`` since the last reset and before the hold began, less those returned on ``rel_valid`` two or more cycles before it began. The interface does not bound M, because the egress side may keep an address after returning its credit. An egress side that returns every address no later than its credit keeps M within the credit depths of the mode's ports plus one, which gives these bounds:

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Mode
     - Ports
     - Bound, depth 16 (reset)
     - Bound, depth 255
   * - 2x100G
     - 2
     - 57 cycles
     - 535 cycles
   * - 4x50G
     - 4
     - 89 cycles
     - 1,045 cycles
   * - 8x25G
     - 8
     - 153 cycles
     - 2,065 cycles

A flush of n such cells can therefore take up to n times the bound longer than without multicast returns, and ``FLUSH_DONE`` and the aged removals waiting behind it are delayed by as much. With no flushed, aged, storm or port-down multicast cell to free, the hold never rises.

Clearing a port's enable bit takes the port down. While it is down, its queues are flushed, its scheduled packets and the unsent rest of a half-sent packet are freed internally, new packets to it are dropped at admission, and anything that reaches it later is freed too. The egress side discards what it holds for the port and returns each address and one credit per entry. A port is drained when its queues and scheduled work are empty, no admitted packet for it is still being received and its credits are back at the programmed depth. Setting the enable bit of a port that is not drained, and writing a new breakout mode before every port of the old and the new mode is drained, are refused with ``pslverr`` and change nothing (DR-7).

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Outcome
   * - Enqueue (last beat) and pop of one queue
     - Both take effect without a bubble, for a queue holding zero, one, two or more packets. With zero packets the new packet is queued and can be popped from the next scheduling decision on.
   * - Release of a cell and allocation
     - The released address is not offered in the same cycle. It may be offered again from four cycles later, in any order with other free addresses.
   * - Two releases in one cycle (egress release and an internal free)
     - Both are taken. Order among free addresses is free.
   * - Credit pulse and emission for one port
     - Both count. The outstanding count does not change.
   * - APB write during traffic
     - Takes effect from the cycle after the access, a ``CREDIT_DEPTH`` write from the second cycle after it. A breakout mode write or a port re-enable that is refused changes nothing. Weights and the quantum apply from the next decision of the queue's port.
   * - ``COMMIT`` write and an admission decision
     - Each decision uses either the old or the new live set, whole. A packet whose first beat is accepted four or more cycles after the write's access cycle is decided with the new set.
   * - ``PORT_ENABLE`` write and an admission decision
     - A packet whose first beat is accepted in the cycle after the write's access cycle, or later, is decided with the new enables. A packet whose first beat is accepted in the access cycle or earlier is decided with the old enables when admission does not stall, and with the old or the new ones when it does. Each decision takes the enables of one cycle for every port of its mask. A packet decided while its port was enabled is queued even if the port goes down before its last beat, and the port's drain then removes it.
   * - ``COMMIT`` write and a group above its new XOFF level
     - The group goes to XOFF within 72 cycles, by the scan, without waiting for an arrival.
   * - Aging and a scheduler pick of the same head
     - The pick wins and the packet leaves normally. The packet behind it is then judged on its own stamp.
   * - Write to a shadowed register and ``COMMIT``
     - APB carries one transfer at a time. A ``COMMIT`` copies every shadow value written by a transfer before it, and a shadow write after it waits for the next ``COMMIT``.
   * - Per-queue counter read and an event of the same queue
     - The read returns every event whose report reached the counters by the edge that ends its setup phase, which for a packet means a first beat accepted four or more cycles earlier when admission does not stall. A later event waits in the queue's delta register for the next read, so none is lost (DR-5).
   * - ``QUEUE_FLUSH`` and a pick or an append of the same queue
     - A packet picked before the flush leaves normally on the egress side. Every other packet of the queue is removed, including packets appended while the flush is pending, and ``FLUSH_DONE`` returns to 1 the first time the queue is empty with nothing picked, in flight or still being freed. A packet picked before the flush does not hold ``FLUSH_DONE`` back, and its cells can still be leaving.

Power-on and first cycles
-------------------------

In the first cycle after ``rst_n`` rises, a ``rel_valid``, an ``egr_credit`` pulse, an ``enq_valid`` beat or an APB access is handled as during the sweep: releases and credits are ignored and counted, no beat is accepted, and APB works.

Two-lane build
--------------

The two-lane build serves a 400 Gb/s port group on the same clock, with two packet enqueues and two packet dequeues per cycle. It is the same RTL built with the define ``LTM_TWO_LANE`` (``rtl/ltm_two_lane.f`` for 16,384 cells, ``rtl/ltm_two_lane_reduced.f`` for 2,048), and everything this document states for the one-lane build holds for it except what this section changes.

Lanes and halves
~~~~~~~~~~~~~~~~

The ingress side has two enqueue lanes and the egress side two dequeue halves. Each per-lane port of the one-lane build becomes a packed array of two elements, one per lane, and each read-address field becomes a packed array with one element per half. Element l of a port whose one-lane width is W takes bits l x W to l x W + W - 1, so lane 0 and half 0 keep the low bits. For example, lane 1's ``enq_len`` is bits 27:14 and lane 1's ``enq_port_mask`` bits 15:8.

.. list-table::
   :header-rows: 1
   :widths: 34 10 20 36

   * - Signals
     - W
     - Element 1
     - Two-lane form
   * - ``alloc_valid``, ``alloc_ready``
     - 1
     - bit 1
     - two allocation streams from one free pool
   * - ``alloc_cell``
     - CELL_W
     - 27:14 (21:11)
     - the address offered on each stream
   * - ``enq_valid``, ``enq_ready``, ``enq_sop``, ``enq_eop``, ``enq_ect``, ``enq_discard``
     - 1
     - bit 1
     - two enqueue lanes, each the one-lane beat interface
   * - ``enq_cell``
     - CELL_W
     - 27:14 (21:11)
     -
   * - ``enq_len``
     - 14
     - 27:14
     -
   * - ``enq_src_port``, ``enq_pri``, ``enq_tc``
     - 3
     - 5:3
     -
   * - ``enq_port_mask``
     - 8
     - 15:8
     -
   * - ``egr_sop``, ``egr_eop``, ``egr_ce``
     - 1
     - bit 1
     - one element per half, valid with the ``egr_valid`` bit of that half's port
   * - ``egr_cell``
     - CELL_W
     - 27:14 (21:11)
     -
   * - ``egr_len``
     - 14
     - 27:14
     -
   * - ``egr_tc``
     - 3
     - 5:3
     -
   * - ``egr_tag``
     - 11
     - 21:11
     -
   * - ``rel_valid``
     - 1
     - bit 1
     - two release lanes, each always accepted
   * - ``rel_cell``
     - CELL_W
     - 27:14 (21:11)
     -
   * - ``rel_tag``
     - 11
     - 21:11
     -
   * - ``egr_valid``, ``egr_credit``, PFC, APB, ``irq``, ``init_done``
     - 
     - 
     - unchanged, ``egr_valid`` with at most one port of each half per cycle

CELL_W is 14 in the full build and 11 in the reduced build, whose bit ranges are given in parentheses.

Egress port p and its eight queues belong to half p mod 2. Ingress port p is bound to lane p mod 2, so in 4x100G each lane carries two 100G ingress ports and in 8x50G four 50G ones, and the packets of one ingress port keep their order. The lane check looks at bit 0 of ``enq_src_port`` alone, in both modes. The block does not check ``enq_src_port`` against the breakout mode, so a packet from ingress port 4 to 7 in 4x100G is taken on its lane and decided like any other, with its own priority group.

Breakout modes
~~~~~~~~~~~~~~

The breakout mode field keeps its codes, and the two-lane build runs them at twice the port speed. Code 1 is 4x100G (ports 0 to 3) and code 2 is 8x50G (ports 0 to 7). Code 0 is refused with ``pslverr``, and after reset the mode is 4x100G. Each half runs the one-lane sequence over its own ports. In 4x100G half 0 serves ports 0, 2, 0, 2 and half 1 ports 1, 3, 1, 3, and in 8x50G half 0 serves 0, 2, 4, 6 and half 1 serves 1, 3, 5, 7. So ``egr_valid`` has at most one bit of each half set, and at most two addresses leave per cycle.

Allocation and release
~~~~~~~~~~~~~~~~~~~~~~

The two allocation streams are valid/ready handshakes from one free pool, and they never offer the same address. An offered address stays on its stream, unchanged, until it is taken, and each stream can hand out one address per cycle. Stream 0 is served first. Stream 1 takes a new address only in a cycle at whose end stream 0 holds one as well, so ``alloc_valid[1]`` rises, or ``alloc_cell[1]`` changes, only in a cycle in which ``alloc_valid[0]`` is high. For example, the last free address goes to stream 0 when both streams are empty, and to stream 1 when stream 0 holds an address that is not being taken. Both streams may offer from the cycle ``init_done`` rises, as in the one-lane build. In the two-lane build the two streams hand out the never-used addresses from 0 up together, and which stream offers which is free. The free cell count register counts the addresses offered on both streams as free, and the sticky exhaustion bit is set when neither stream offers one.

Each release lane takes one address per cycle, always, in any order, and an address may come back on either lane whatever half sent it. An address released in cycle t on either lane is never offered again before cycle t + 5, one cycle later than in the one-lane build, and from then on in any order with other free addresses. A charged release on either lane lands in the ingress counts in cycle t + 4, as in the one-lane build, so a decision in cycle D sees the releases of both lanes up to cycle D - 5.

The releases of a multicast cell on both lanes count together, and the cell is freed, and leaves its group, at its R-th release. Both lanes may return the same multicast cell in one cycle, as two of its replicas. The two releases then count as lane 0's followed by lane 1's, so one of them frees the cell when they bring its count to R. An address must still come back once for each replica it was sent as. A unicast address returned on both lanes, or a multicast address returned more than R times over both lanes, is an error of the egress side that the block does not detect, as a second return is in the one-lane build. The address is then freed twice, or its count is left wrong for its next use.

Releases on either lane before ``init_done`` are ignored, and the release-before-init counter counts each of them, two in a cycle in which both lanes carry one.

Enqueue and stalls
~~~~~~~~~~~~~~~~~~

Each lane is a complete one-lane beat interface, and every beat of a packet comes on one lane. Ingress port p must use lane p mod 2.

A first beat whose ``enq_src_port`` belongs to the other lane starts a wrong-lane packet. The lane check comes before every rule of the decision table, so the packet counts only as a wrong-lane drop, whatever else is wrong with it. It is dropped with all its beats and its cells are freed uncharged. ``INT_STATUS.WRONG_LANE`` is set and ``CNT_WRONG_LANE`` counts the packet, while it is not counted as admitted, not reported to the PFC generator and takes no replica ids. In the per-queue counters each port of its mask that is enabled and inside the breakout mode counts a stream drop (``Q_DROP_STREAM``), and each other port of the mask a port-down drop (see Per-queue counters in the register section). Like any first beat, it fails an admitted packet that is still open on its lane (sop inside).

Both ``enq_ready`` bits are always equal, because the two lanes of admission advance together once a beat is accepted and a stall of either lane holds both. A beat offered on one lane is taken in a cycle in which ``enq_ready`` is high, whatever the other lane does. Both bits are low only

* up to the cycle in which ``init_done`` rises,
* while a lane must free a dropped cell and its drop hand-off already holds two, or
* while a lane fails an admitted packet and its failed-packet hand-off already holds two failed packets that wait for their maintenance walker.

Each lane's drops share an internal release port with one maintenance walker, lane 0 with the walker of half 0 and lane 1 with that of half 1, and a waiting walker takes one cycle in eight of its port. So drops stall admission in at most one cycle in eight, as in the one-lane build, also while both lanes drop every beat and both walkers have cells to free.

A failed packet of lane l goes to the walker of half l when its cell links reached half l, and to the walker of the other half otherwise. A multicast packet whose links reached both halves therefore goes to the walker of its own lane's number. When both lanes hand a failed packet to one half in the same cycle, lane 0's goes first and lane 1's waits behind it. A failed packet waits for as long as its walker needs for the cells ahead of it, as in the one-lane build.

Line-rate unicast, multicast within the replica id rules, and overload in which every arriving cell is dropped while the walkers have nothing to free never lower ``enq_ready``.

Decisions
~~~~~~~~~

While admission does not stall, a first beat accepted in cycle t on either lane is decided in cycle t + 3. First beats are thus decided in the order they were accepted, by cycle, and in one cycle lane 0's before lane 1's. Every rule of Admission thresholds, ECN marking, Multicast and Replica ids holds for each decision, with one difference for lane 1. The two packets of one cycle never share a priority group, because their ingress ports differ, so every group check (shared limit, headroom, XOFF, replica id limit and id headroom) is exact on both lanes. For the counts that both lanes share, lane 1's decision counts lane 0's packet of the same cycle at its largest charge, whatever lane 0 decides, except in the queue that both packets name when lane 0 admits its packet into it:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Count seen by lane 1
     - Lane 0's packet of the same cycle counted as
   * - Shared count and dynamic limit of a queue that lane 1's packet checks
     - all its cells as shared, when the queue is that of its class on one of its ports, except that a unicast packet which lane 0 admits into the queue counts at its own reserved and shared split while lane 1's packet takes reserved cells there
   * - Egress pool use
     - all its cells, reserved ones included, times its number of ports for a multicast packet, or once for a unicast one
   * - Ingress shared pool use
     - all its cells, reserved ones included, also for a lossless packet
   * - Replica ids in use and free ids
     - its number of ports, for a multicast packet

Here lane 0's ports are those of its mask that are enabled and inside the breakout mode, including ports whose queue is in a pause storm, because the storm rule is applied in the decision itself. A lane-0 packet with one such port counts as unicast. A lane-0 first beat that is dropped before the storm rule (bad length, empty mask, port down, discard or wrong lane) counts for nothing, and lane 1 is then decided as if lane 0 had no first beat in that cycle. Every other lane-0 first beat counts at its largest charge, including one that the storm, threshold, ECN or replica id rules drop and one that fails at its own first beat. Lane 1 also does not see a reversal that lane 0 makes in the same cycle, for a packet that fails on lane 0.

Free replica ids are counted up to 16 in the two-lane build, and each lane's decision sees at most 8 of them, as in the one-lane build. Lane 1's decision counts lane 0's multicast packet of the same cycle at C0 ids, the number of its ports as above, whether lane 0 admits it or not. A lane-1 packet that needs R ids is therefore dropped for too few free ids (a multicast drop, counted in ``CNT_MCAST``) only when C0 + R is more than the free ids that the decision sees by the rule of Replica ids, so lane 1 can take every id that lane 0's packet leaves. For example, with 12 free ids and a lane-0 multicast packet to eight ports, a lane-1 packet of four replicas passes this rule and one of five is dropped. With 16 or more free ids neither lane's packet is dropped by it.

Lane 1's reserved split is exact, because it uses lane 0's reserved charge as decided. For example, with a queue 3 cells below its minimum and a 2-cell packet to it on each lane in one cycle, lane 0's packet takes 2 reserved cells and lane 1's takes 1 reserved and 1 shared. The same select sets the queue count of lane 1's limit. A lane-0 unicast packet that is admitted, not dropped on its ECN ramp and does not fail at its own first beat is charged to its queue at its exact split, and when lane 1's packet to that queue still takes reserved cells, lane 0's packet took only reserved cells and its exact charge is what lane 1's limit counts. When lane 1's packet takes no reserved cells, lane 0's cells all count as shared, those it took as reserved included. For example, take 8x50G with only port 7 up, queue 56 (port 7, class 0) empty with a minimum of 59 cells and alpha code 0 (1/128), an egress pool of 4,096 cells and lossy packets. In one cycle lane 0 sends 33 cells and lane 1 32 cells to queue 56. Lane 0's packet takes 33 reserved cells. Lane 1's takes 26 reserved and 6 shared, and its limit compares 6 shared cells with the free count of 4,096 - 33 = 4,063 cells times 1/128, which allows 31, so both packets are admitted. Counted as shared, lane 0's 33 cells would have taken lane 1's count to 39 and dropped it. The charges that land in the counters are the exact ones, so every counter still equals its recomputed sum. Lane 1's rule can only drop, mark or send to headroom a packet that an exact count would have let through, near a limit. The arrival that lane 1 reports to the PFC generator also counts lane 0's packet at its largest charge in the ingress pool.

The egress pool's use E takes departures off one cycle later than in the one-lane build, and both the free checks and the dynamic limits use it without the departures of the decision's own cycle. So for a decision in cycle D, the E that sets F_e and the queue limits, for unicast and multicast packets alike, still counts as used the shared cells of pops in cycles D - 3 and D - 2 and of reversals in cycles D - 2 and D - 1. The queue and group counts, the ingress pool, the reserved split and headroom keep the timing of Admission thresholds. ``EGRESS_USED`` shows a pop or a reversal one cycle later than in the one-lane build. The late departures can only refuse a lossy packet near the end of the egress pool.

Each of the eight ECN LFSRs takes two steps per cycle. Take the reset value as step 0 of each LFSR and the first cycle in which ``rst_n`` is high as cycle 0. A decision in cycle k draws step k in the one-lane build, and steps 2k - 1 (lane 0) and 2k (lane 1) in the two-lane build, so two packets decided in one cycle draw independently. For example, first beats accepted in cycle 20,000 on both lanes are decided in cycle 20,003 and draw steps 40,005 and 40,006. Each lane takes o by the rule of ECN marking, so lane 1's o does not include lane 0's packet of the same cycle, nor any packet decided in the two cycles before. The reset values are those of the one-lane build.

Appends and queue order
~~~~~~~~~~~~~~~~~~~~~~~

A unicast packet whose last beat is accepted in cycle t on either lane is appended to its queue in cycle t + 5 while admission does not stall. Each lane replicates its own multicast packets, one replica per cycle in that lane's cycles without a unicast append, lowest port first. In one cycle lane 0's append, unicast or replica, goes ahead of lane 1's. The packets of a queue leave in append order, so two packets of one ingress port leave in the order they were enqueued, and two unicast packets of different lanes whose last beats were accepted in the same cycle leave lane 0's first when they go to one queue. Two appends to one queue in a cycle, and two appends meeting a pop of a queue that holds one packet, are taken without a stall. ``Q_PACKETS`` counts both lanes' packets of the queue.

Read address and credits
~~~~~~~~~~~~~~~~~~~~~~~~

Each half makes one scheduling decision and emits at most one cell per cycle, over its own ports and queues. In 4x100G a port has a slot every second cycle and in 8x50G every fourth, and a queue is popped at most every second cycle. Credits, the pick limits (4 cells in 4x100G, 3 in 8x50G), pause, shapers, flush, port down, aging and the watchdog work per port as in the one-lane mode with the same sequence (2x100G for 4x100G, 4x50G for 8x50G). With back-to-back single-cell packets on both lanes and on every active port, and enough credit, two packets are enqueued and two cells leave every cycle, in 4x100G and in 8x50G.

The multicast hold stops multicast cells in both halves. A walker's counted release waits only for the multicast returns on the release lane with its half's number, but either lane can carry the cells of both halves. So M counts the multicast addresses sent by both halves before the hold began, less those returned on either lane two or more cycles before it began. Each waiting release is taken within 24 + M cycles after its walker hands it to the cell pool, and the hold lasts at most M + 8 cycles, as in the one-lane build. An egress side that returns every address no later than its credit keeps M within the credit depths of the mode's ports plus two, one for each release lane, which gives these bounds:

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Mode
     - Ports
     - Bound, depth 16 (reset)
     - Bound, depth 255
   * - 4x100G
     - 4
     - 90 cycles
     - 1,046 cycles
   * - 8x50G
     - 8
     - 154 cycles
     - 2,066 cycles

Buffer partition
~~~~~~~~~~~~~~~~

The partition rule of Admission thresholds holds with the in-flight terms of both lanes and both halves:

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Term
     - Cells in the two-lane build
     - Largest value
   * - A
     - Addresses the ingress side holds on both allocation streams.
     - as the ingress side is built
   * - 18
     - The 9 undecided and dropped cells of each lane.
     - 18
   * - F
     - Failed packets, two in each lane's hand-off and, in each half, one held by the dequeue engine, eight in the maintenance work queue and one being walked.
     - 864, or 0 for a stream without errors
   * - T
     - Per enabled port, the picked cells not yet emitted (at most 39 in 4x100G and 38 in 8x50G) plus the cells the egress side holds. Further, 3 released cells on each of the four release ports (two egress lanes, two internal ports) and up to nine maintenance packets of 36 cells for each of the two walkers.
     - 0 when every ``Q_MIN`` is 0

The reset value of ``INGRESS_POOL`` takes an ingress side that holds up to 32 addresses on each stream, so A = 64, with F at its largest. It is ``NUM_CELLS`` - 2 x (32 + 9 + 12 x 36), which is 15,438 cells in the full two-lane build and 1,102 in the reduced two-lane build. An ingress side that holds more than 32 addresses on a stream must lower ``INGRESS_POOL`` by the difference before it sends traffic.

For example, in 8x50G with no queue minimums, an ingress side that holds at most 32 addresses on each stream and a stream without errors, the term is 64 + 18 = 82 cells. A 7:1 incast at 1 km with 9,216-byte frames needs 2,268 cells of headroom, and the ingress pool can then take 16,384 - 2,268 - 82 = 14,034 cells.

The headroom per cable length in 4x100G and 8x50G, and the cables at which a 7:1 incast in 8x50G fits the full two-lane build, are tabulated in the specification (Headroom of a lossless group, Two-lane build). The reduced two-lane build leaves 1,454 cells for headroom with the same partition (2,048 cells less 306 in flight and an ingress pool of one maximum frame per port). A 7:1 incast in 8x50G therefore fits it at 1 m with 64-byte or 9,216-byte frames and at 100 m with 9,216-byte frames (756 cells), but not at 100 m with 64-byte frames (1,554 cells) or at 1 km.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Outcome
   * - First beats on both lanes
     - Decided in one cycle, lane 0 first, lane 1 by the rule of Decisions.
   * - A wrong-lane packet beside a packet on the right lane
     - The wrong one is dropped. A wrong-lane packet on lane 0 counts for nothing in lane 1's decision, and one on lane 1 leaves lane 0's decision unchanged.
   * - Appends of both lanes to one queue, with or without a pop of it
     - All take effect in that cycle, lane 0's packet ahead of lane 1's.
   * - Failed packets of both lanes for one half's walker
     - Lane 0's is handed over first, and lane 1's waits.
   * - Releases of one multicast cell on both lanes
     - Both count, lane 0 first. One of them frees the cell when the count reaches R.
   * - Releases of one unicast cell on both lanes
     - An error of the egress side, not detected. The cell is freed twice.
   * - Releases on both lanes and two allocations
     - All are taken. A released address is never offered before five cycles later.

Registers
---------

.. include:: registers.rst
