Design review
=============

The plan was reviewed before any RTL from the requirements and the plan alone, and a second time later by reading the plan against the requirements. Each finding below has the failing case, its severity, the fix now in the design (or why there is none) and the test or run that covers it. A finding whose part is not built yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A lossless group alternates between a queue under its minimum, which drains, and a paused queue. Releases of the reserved cells came off the group's shared count, so shared stayed near zero while the paused queue grew, XOFF never fired and the buffer ran dry.
     - high
     - The descriptor records the cells charged as reserved, the dequeue engine tags exactly those cells, and a tagged release comes off reserved. Multicast ingress charges are always shared.
     - ``top.test_thresholds`` (DR-1 case)
   * - DR-2
     - A multicast release reaching its count, a unicast release and a dropped beat free three cells in one cycle into a free list that takes two. A pointer is lost.
     - high
     - Unicast releases pass a delay line as long as the release-count pipeline, so each release port frees at most one cell per cycle.
     - ``unit.cell_pool`` (DR-2 directed case)
   * - DR-3
     - In 2x100G the scheduler picks an aged head. Before the pop lands, the maintenance popper also sees the aged head and pops, removing the next, good packet.
     - high
     - Aging acts only on a queue with no pops in flight.
     - ``top.test_aging`` (DR-3 sweep in 2x100G), ``unit.scheduler``
   * - DR-4
     - Maintenance took one slot in four and walked flushed jumbos in the port's own emission slots, so a line-rate class on the same port fell to about 10% during a flush.
     - medium
     - A separate maintenance walker uses only cycles the port walkers and drops leave free, with a one-in-eight guaranteed share. Maintenance pops take at most one slot in eight of a port that is up.
     - ``top.test_flush``
   * - DR-5
     - A multicast packet to eight ports with one replica admitted needs eight counter updates in one cycle, more than the counter RAM's one read-modify-write.
     - medium
     - Per-queue delta registers folded into the counter RAM round robin.
     - ``unit.csr`` (eight queues in one cycle on the event pins), ``top.test_counters`` (DR-5 case, a multicast packet updating eight queues)
   * - DR-6
     - A 36-cell packet is charged, then ends after two beats. Only two cells were uncharged, so counters drift up by 34 cells per error.
     - high
     - The charge record rides with the packet, and a failure reverses the whole charge in one step and hands the linked cells to the maintenance walker uncharged.
     - ``top.test_stream_errors``
   * - DR-7
     - A replica appended to a port after its one-shot flush is never released. A port with queued packets is disabled and moved out of the breakout mode, so its flush never ends.
     - high
     - Port down is a state with its flush armed while the port is disabled. A drained status gates re-enable and mode changes with ``pslverr``.
     - ``top.test_port_down``
   * - DR-8
     - The block alone is reset in mid-traffic. The egress side returns a pre-reset address in the first cycle after reset, and it enters the free list while the never-used counter hands it out again.
     - high
     - Releases and credits are ignored until ``init_done``. The specification requires the ingress side to drop held pointers and the egress side to discard its entries on a reset of the block.
     - ``unit.cell_pool`` (DR-8 directed case), ``top.test_reset``
   * - DR-9
     - Credits reset at port down either overflow with the egress side's discard pulses or deadlock a port at zero.
     - high
     - Credits are never reset. The egress side returns one credit per discarded entry, and drained requires credits back at depth.
     - ``unit.port_calendar``, ``top.test_port_down``
   * - DR-10
     - A jumbo that crosses the shared limit goes to headroom while shared stays below the limit, so XOFF never fires. A lossy group draining raises the limit and sends XON while lossless headroom is still full.
     - high
     - XOFF holds while headroom is above zero or shared is at or over the limit. XON needs headroom at zero.
     - ``top.test_thresholds`` (DR-10 case), ``unit.pfc_gen``, ``top.test_incast``
   * - DR-11
     - Charging every length to both the guarantee and the deficit gives 12.5/12.5 Gb/s instead of 17.5/7.5 for a guaranteed queue.
     - high
     - Each pick carries its tier and the returned length is charged by tier. A minimum DWRR quantum bounds the late-charging error.
     - ``top.test_sched_tiers`` (DR-11 case, 17.57 and 7.43 of 25 Gb/s against 17.51 and 7.49), ``top.test_sched_share``, ``unit.scheduler``
   * - DR-12
     - The descriptor FIFO room was counted in packets, so two or three jumbos still left after a pause.
     - medium
     - A pick is allowed only while the port's committed cells are fewer than the pick-to-emission latency in slots. After a pause the frame in progress and one more leave, or with small frames at most that many cells (4, 3 or 2 by mode), which keeps every port at line rate.
     - ``unit.scheduler``, ``top.test_pause``
   * - DR-13
     - At 10 km a 25G source needs about 3,800 cells of headroom with 64-byte frames, so 7:1 incast needs more than the buffer.
     - medium
     - None, a capacity limit. The specification tabulates the covered cable length per frame size and number of lossless groups.
     - The headroom table of the specification. ``top.test_incast`` runs jumbo frames from 1 m to 10 km and shows drops with too little headroom; small frames are not run.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - With a small alpha the shared limit of an empty pool can be below the hysteresis (31 cells against 36), so XON needs a negative occupancy and an empty group stays paused for ever.
     - high
     - The shared limit asserts XOFF only while shared occupancy is non-zero, and XON is sent when headroom is zero and shared is zero or below the limit minus the hysteresis. Rule stated in the specification.
     - ``top.test_thresholds`` (SR-1 case), ``unit.pfc_gen``
   * - SR-2
     - Reversing a failed packet's recorded charge field by field underflows a counter that departures reclassified while the packet arrived (headroom 16 - 36).
     - high
     - The reversal is by cell total with the departure rules: queue shared before reserved, group reserved by the record and the rest headroom first, then shared.
     - ``top.test_review_cases``, with concurrent releases and pops, and ``top.test_thresholds`` for the headroom form
   * - SR-3
     - Lossless multicast to eight ports uses up the replica ids with few cells occupied, so packets are dropped with no pause sent.
     - high
     - Replica ids are accounted per priority group like cells: a shared id pool, a limit per group, an id headroom per lossless group for the round trip's packets times eight, and id terms in the XOFF rule. The ids were doubled to 8,192 and the partition inequality takes the id headroom.
     - ``top.test_multicast_sr`` (SR-3 case), ``top.test_multicast_ids``, ``unit.pfc_gen``
   * - SR-4
     - Lossy broadcast needs more append cycles than exist, stalls ``enq_ready`` for all sources, and lossless packets pile up before admission, where no pause covers them.
     - high
     - Replicas are appended from a side FIFO in spare cycles. The FIFO holds ``NUM_REPLICAS`` / 2 packets in RAM, so it cannot fill before the ids run out, and the id rules of SR-3 drop lossy multicast and pause lossless multicast early enough.
     - ``top.test_multicast_sr`` (SR-4 case, lossy broadcast), ``top.test_multicast_fifo`` (SR-4 with lossless broadcast), ``unit.mc_replicator``
   * - SR-5
     - With the minimum quantum, DWRR turns are larger than a queue can hold. Queues of weights 128 and 64 offered 75% each empty during their turns and each gets 50%.
     - high
     - The round is split into 128 sub-rounds of at most one quantum per queue, a queue's weight spread evenly over them, deficits carried across.
     - ``unit.scheduler``, ``top.test_review_cases``
   * - SR-6
     - With alpha above 1 a group's limit can exceed the shared pool's free cells, so a jumbo overdraws the pool into headroom and queue minimums, and a negative free count read as unsigned gives a huge limit.
     - high
     - A packet is charged to a shared pool only if its shared cells fit in the pool's free count, taken as zero when negative. Rule stated in the specification.
     - ``top.test_thresholds`` (SR-6 case)

Review of the feature-complete design
-------------------------------------

The landed RTL, documents and known-issues list were read against the requirements once every unit ran at the top level. Each finding is listed with the test or run that now covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR-1
     - The partition rule added the egress and the ingress shared pools, but every admitted shared cell is charged in both views and lossless packets skip the egress check. Software that kept the rule (2,700 cells in each pool with 10 km headroom) left about half of the shared buffer unused.
     - medium
     - Each cell is counted once, in the ingress view: queue minimums, the ingress pool, all headroom and the cells no view holds must fit in ``NUM_CELLS``, and the egress pool may be as large as the buffer. The interface gives the in-flight term. The egress use counter was widened, because lossless multicast can take it past ``NUM_CELLS``.
     - ``top.test_incast_partition``, ``top.test_partition_fill``
   * - PR-2
     - A multicast packet with two or more ports left took no ECN ramp, so a congested queue reached by multicast was never marked.
     - medium
     - Each replica takes its own queue's ramp with its own draw (one LFSR lane per egress port). A marked replica carries ``egr_ce`` alone, and a lossy replica that is not ECN-capable leaves the mask on an ECN drop.
     - ``unit.admission``, ``top.test_multicast_admission``
   * - PR-3
     - Every replica of a lossy multicast packet was checked against the same egress free count, so one packet could take the egress use (R - 1) x n cells past ``EGRESS_POOL``.
     - medium
     - A lossy packet keeps its replicas lowest port first while their shared cells fit the free count together. A checker asserts that lossy admission never takes the egress use past the pool.
     - ``unit.admission``, ``top.test_multicast_admission``
   * - PR-4
     - Raising ``PFC_QUANTA`` and ``PFC_REFRESH`` in one commit let the partner's pause run out, because the partner keeps the last frame's quanta until the next refresh.
     - medium
     - A commit that changes either value sends a frame with the new quanta two cycles after the commit on every port with a priority in XOFF, and restarts its refresh period.
     - ``unit.pfc_gen``, ``top.test_pfc_commit``
   * - PR-5
     - The ECN ramp was undefined for ``ECN_KMAX`` below ``ECN_KMIN``, and the cycle from which a decision sees a ``PORT_ENABLE`` write was not stated.
     - low
     - The ramp becomes a step at ``ECN_KMIN``. A first beat accepted in the cycle after the write's access cycle, or later, sees the new enables.
     - ``unit.admission``, ``top.test_admission_rules``
   * - PR-6
     - On a port that is down, aged heads were counted as port down while the register document read as if they counted as aged.
     - low
     - Documents fixed to the design: a queue being drained loses every packet to the drain, which counts it by its own cause.
     - ``top.test_aging_port_down``
   * - PR-7
     - The 2% target was measured with two queues per port only.
     - low
     - Test added with all eight queues of a port overloaded (strict and shaped, two guaranteed, five DWRR).
     - ``top.test_sched_full_port``
   * - PR-8
     - The proof of the maintenance walker's share found that a multicast cell freed with its count waits while the egress side returns multicast cells in every cycle, because the release counts take one counted update per cycle and the egress release port is never stalled.
     - medium
     - After the walker's counted release has lost 16 cycles to counted egress releases, the cell pool raises a multicast hold, and the dequeue engine sends no multicast cell until the release is taken. It is taken within 24 + M cycles, M being the multicast cells sent and not yet counted when the hold rose (interface, Queue flush and port down). A second count lane was not taken, because the count RAM's macros have one read port. Six cases were then worked through the mechanism by hand: a flush meeting a multicast stream, the egress side and the walker releasing one cell in the same cycle, reset in mid-hold, aging beside another port's stream, a failed packet while the hold is up and a port going down in mid-hold. ``top.test_maint_release`` runs them against an egress side holding a backlog of about 580 multicast returns, plus a hold that begins inside a multicast packet while unicast ports keep sending and a port taken down while the hold has stopped its replica halfway, and every hold, ``FLUSH_DONE``, aged removal and ``PORT_DRAINED`` kept to the stated bounds. None needed an RTL change. They led the interface to state that ``FLUSH_DONE`` follows the last release of the flushed cells and not their free, and that the waits of ``enq_ready`` for a failed packet and of aging grow with the hold.
     - ``formal.maint.wait`` (unbounded), ``formal.pool.maint_share``, ``ltm_maint_wait_check`` in every top-level test, ``top.test_maint_release``

Review of the two-lane plan
---------------------------

The plan of the two-lane build was reviewed once before its RTL, by reading it against the requirements, the one-lane plan and the one-lane specification. The review found no fault in two appends to one queue with a pop of the one-packet queue, in stamp aliasing, the pop-time merge, the partial release counts, the RAM port budget of the link and count copies, the per-half calendars, pop spacing, pick limit and maintenance share, the side FIFO's capacity with one id pool, the hold with two walkers, or flush and port down in one half while the other lane appends.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TL-1
     - Lane 0's one-cell packet fails the open packet of its lane while the failed-packet hand-off is full, so it waits inside admission. Lane 1's packet of the same flow, already decided, ends a cycle later and is appended first, and the flow is reordered.
     - high
     - Once a beat is accepted both lanes of admission advance together. A stall of either lane holds both and lowers both ``enq_ready``, so appends keep their fixed latency and lane order. The interface lists every such stall. Ingress ports are bound to lanes, so a flow stays on one lane.
     - ``unit-tl.admission`` (stall cases and the decision-order case), the lockstep and acceptance-order assertions of ``ltm_admission_check``, ``top-tl.test_tl_same_queue``, ``top-tl.test_tl_failures``
   * - TL-2
     - Two exact decisions per cycle form a dependency loop that no extra stage removes, and a lossy multicast packet on lane 0 has nine possible egress charges, each multiplying lane 1's compares on the path that was already the tightest in the block.
     - high
     - Ingress port p uses lane p mod 2, so the pair of one cycle never shares a priority group and the group checks stay exact. For the shared counts lane 1 counts lane 0's packet at its largest charge, with the reserved split exact by a select that is registered as the beats enter the second stage. The deciding stage was timed alone at the slow corner before the rest of the two-lane RTL (+181.4 ps for admission alone after the changes described in the specification, Admission in the two-lane build, and +196.7 ps on the current RTL, ``make -f syn/adm_timing.mk ADM_BUILD_F=rtl/ltm_two_lane.f``). The full two-lane build meets the clock with +103.4 ps in synthesis and +29.3 ps in its layout estimate (``make synth-two_lane``).
     - ``unit-tl.admission`` (shared-count and reserved-split cases), ``make -f syn/adm_timing.mk``, ``make synth-two_lane``
   * - TL-3
     - In 4x100G at line rate, an ingress side that fills lane 0 every cycle leaves it no idle append cycle, so a multicast packet in its side FIFO is never appended and later multicast is dropped for lack of ids.
     - high
     - Lane binding caps each lane at the one-lane rate, which leaves about 22% idle append cycles on each lane at line rate.
     - ``top-tl.test_tl_throughput``, ``top-tl.test_tl_multicast``
   * - TL-4
     - Two unicast packets to one port decided in one cycle take the same LFSR value, so both are marked or neither, and at probability 0.5 they always agree.
     - medium
     - Each LFSR steps twice per cycle, and lane 1 takes the second value.
     - ``unit-tl.admission`` (ECN case), ``top-tl.test_tl_ecn``
