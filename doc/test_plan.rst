Test plan
=========

Ludza-TM is tested at two levels. The two hardest units, the cell pointer manager and the queue link manager, have SystemVerilog testbenches of their own with a model in the testbench, and so do the scheduler and the port calendar, whose in-flight tracking and slot sequences are easier to reach there. Everything else is tested at the top through its ports by cocotb tests written from the interface document, against a Python transaction-level model. Bound checker modules with concurrent assertions run in every test, and a failed assertion fails the test that was running. All tests use fixed seeds.

The unit testbenches run with ``make unit-<name>``, and on the reduced build with ``make unit-reduced-<name>``. The top-level modules run with ``make top-<module>`` on the full build. The same top-level modules also build and run under Verilator (``make top-vl-<module>``), which is the simulator that measures line and branch coverage.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``unit.cell_pool``
     - One allocation and two releases per cycle with random backpressure, multicast release counts (R from 2 to 8, back-to-back releases of one cell on both ports), no pointer handed out twice or lost, DR-2 (three frees meeting in one cycle), DR-8 (reset in mid-traffic, releases before ``init_done`` ignored and counted), every port used in the first cycle after reset.
   * - ``unit.queue_link``
     - One append and one pop per cycle against a model of 64 FIFO queues, every same-queue case (append and pop of one queue with 0, 1, 2 and 3 or more packets, pop right after append), cell-link write and read forwarding, and the three counterexamples of the pipeline model.
   * - ``unit.scheduler``
     - Picks in flight in 2x100G (a queue with k packets picked exactly k times, maintenance pops counted), the committed-cell limit per mode, paused classes and down ports never picked, maintenance spacing, DWRR shares against an independent fair-share model (128:64, 3:1 with mixed lengths, 1:2:4:8, and the second review's capped 75% case), one pop per cycle in every mode. Strict classes starving the lower tiers and yielding under pause, guarantee plus weighted excess for mixed guaranteed and DWRR queues, queue and port shaper rates from RATE 213 up, aging pops never taken while a pick of the queue is in flight.
   * - ``unit.pfc_gen``
     - The XOFF/XON rule against a model every cycle, with random arrivals and scan answers, refresh periods, quanta and commits; SR-1, DR-10, an arrival meeting a stale scan of its group, refresh while XOFF holds, the XON frame, a lossless mask change in XOFF; the replica id terms at rooms 7, 8, 15 and 16, a group with no ids and no room, cells and ids holding XOFF together. A commit that changes the quanta or the refresh period resends the frame two cycles later, and a partner whose pause must never run out over raises and lowers at random points of the period.
   * - ``unit.csr``
     - Every register's reset value, range checks and read-back, shadow and live sets and COMMIT, the replica id settings and statistics, the eleven per-queue counters against a model of the event pins (every drop cause, the removal classes of maintenance pops, mark bytes, multicast decisions on eight queues in one cycle, reads racing updates, the latched high half, the carry into the high word, the 48-bit wrap).
   * - ``unit.mc_replicator``
     - Unicast passing through, multicast appends of two to eight ports with reservations and cancels, id returns in random order: every replica appended once in append order, no id handed out twice, unicast never delayed, the side FIFO filled to its 4,096 packets (512 reduced), packets back to back and into an empty FIFO, RAM read and write in one cycle, reset with a deep FIFO.
   * - ``unit.admission``
     - A cocotb testbench at the unit's own boundary (``dv/unit/admission``), in which the bench drives every neighbour of admission: enqueue beats with gaps, every pop, release and free replica id count, the live settings with their commit, port and storm states, and backpressure on the drop and chain ports. A cycle-exact model written from the documents predicts every decision, reserved split, mark and LFSR draw, and every output is checked against it (decision and failure reports, appends with their descriptors and per-replica marks, cell links, frees and partial chains, replica id reservations and cancels, PFC arrivals, events), with statistics, watermarks and scan answers at quiet points. Directed cases cover every row of the decision table, DR-1, DR-6 with SR-2, DR-10, SR-3, SR-6, one port left, ECN per replica, the egress pool filled lowest port first, the ECN step, packets failing at their own first beat, and a pop, release, id return, id cancel, commit, port down, storm or free-id change in each cycle around a decision. Random traffic in six profiles with a reset in mid-traffic, from a random start state of the unit's flops, on both builds.
   * - ``unit.watchdog``
     - Timer, storm entry at the timeout, restore, a pop restarting the timer, lossless mask changes, timeout 0 off.
   * - ``unit.port_calendar``
     - Slot sequences per mode and at mode changes, credits against the depth, extra and early credit pulses ignored and flagged, drained status.
   * - ``unit.ram``
     - Both RAM wrappers against a plain array for the shapes the design uses, flops and tiled macros, packed and unpacked.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - What it checks
   * - ``test_model``
     - The reference model alone.
   * - ``test_registers``
     - Reset values during and after the sweep, access rules and ``pslverr``, pulses before ``init_done`` counted.
   * - ``test_throughput``
     - The throughput target: 20,000 cycles of back-to-back single-cell packets in each breakout mode, one beat accepted and one cell emitted every cycle, ``enq_ready`` never low. Prints the figures.
   * - ``test_random_traffic``
     - Random lengths up to 9,216 bytes on all active ports with allocation backpressure and credit starvation, per-queue order and contents, pointer conservation and every occupancy counter at quiet points.
   * - ``test_same_queue``
     - Enqueue and pop of one queue in the same cycle for queues of zero, one and two packets, by sweeping the last beat around the credit return.
   * - ``test_stream_errors``
     - Every enqueue stream error of the interface document, each checked for no leaked cell and exact counters (DR-6).
   * - ``test_reset``
     - Reset in mid-traffic from a random start state, an access on every port in the first cycle after reset and after ``init_done`` (DR-8).
   * - ``test_flush``
     - Queue flush in mid-traffic, flush done, no leaked cell, and a line-rate queue of the same port keeping its rate (DR-4). Flush writes timed against picks of the queue, with appends while the flush is pending.
   * - ``test_port_down``
     - Port disabled in mid-traffic and while a packet is half sent, drained status, re-enable and mode change refused before drained (DR-7), credits back at depth (DR-9).
   * - ``test_pause``
     - After ``rx_pause`` rises, a class stops within the committed-cell rule of the interface, in each mode, with small, mixed and jumbo frames, and every frame that leaves during short pause windows was picked with fewer cells committed than the limit (DR-12).
   * - ``test_interface_rules``
     - Allocation stability under backpressure and the four-cycle reuse of a released address, a credit and an emission in one cycle, credit depth and DWRR weights written during traffic, ``enq_ready`` while most beats are dropped, ``init_done`` timing, back-to-back APB transfers and ``irq``.
   * - ``test_review_cases``
     - The second review's failed-packet reversal with concurrent departures (SR-2) and the DWRR shares with emptying queues (SR-5).
   * - ``test_thresholds``
     - Random threshold settings with bursts to paused queues, every decision, reserved split, tag, statistic, pool use, counter and XOFF bit against the model; DR-1, DR-10, SR-1 (alpha 1/128, and 1/4 under bulk load), SR-2 in its headroom form, SR-6.
   * - ``test_admission_corners``
     - A commit that puts a group above its new XOFF level, pointer exhaustion while headroom is in use, alpha changed with the pool full, headroom and pools lowered below their use, and the COMMIT rules (shadow read-back, refused writes, one set per decision, the new set four cycles after the commit).
   * - ``test_ecn``
     - Mark and drop ramps against a 4-sigma binomial bound over the ramp and each quarter of it, the ramp edges, a saturated slope.
   * - ``test_pfc``
     - XOFF within 8 cycles of the first beat and XON within 72 on every port, refresh period and quanta, XON frames, lossy priorities never shown, mask changes by commit, frame rules under load in 4x50G. Refresh frames of all eight priorities, four lossless on each of two ingress ports.
   * - ``test_incast``
     - The 7:1 incast target in 8x25G at the cable delays of 1 m, 100 m, 1 km and 10 km with the headroom of the specification's formula: no lossless drop; and a case with headroom below the delay, where drops must be seen.
   * - ``test_sched_share``
     - The 2% target in every breakout mode over 50 round periods, a guaranteed and a DWRR queue with different weights and random lengths. The weights 128 and 64 case over 50 rounds runs only with ``LTM_LONG=1``.
   * - ``test_sched_tiers``
     - Strict classes starving the lower tiers, highest class first, a paused strict class blocking nothing; guarantees ahead of DWRR and not carried over; DR-11. The strict class ahead of the other tiers on a port of 8x25G.
   * - ``test_shapers``
     - Queue and port shapers at 10 Mb/s, 1 Gb/s, 10 Gb/s and line rate against the document's bound, commits that apply a rate and refill, shaped queues holding back nothing else.
   * - ``test_aging``
     - Aging settings through commit, removal between the limit and its bound with ``CNT_AGED``, DR-3 in 2x100G, aging beside a line-rate class, multi-cell heads with pointer conservation, eight classes of one port aging together, aging meeting a flush.
   * - ``test_multicast``
     - Random multicast to one to eight ports among line-rate unicast in 8x25G and 4x50G: every cell freed exactly once, each queue in FIFO order, ``enq_ready`` never low, the ownership invariant at quiet points.
   * - ``test_multicast_cases``
     - The last port of a multicast packet going down mid-replication, a replica flushed before it is sent, masks and replica counts (R = 0, 1, 2 to 8), a multicast packet failing after admission, a replica aged in a paused queue.
   * - ``test_multicast_pointers``
     - DR-2 at the top level (a multicast count reaching R, a unicast release and a dropped beat in one cycle), reset mid-replication, replica ids used up and returned.
   * - ``test_multicast_ids``
     - The replica id rules: shared ids, then id headroom, then a lossless drop, with XOFF at a room below 8 and XON at 16; a lossy group stopped by its limit beside others, the shared id pool, a broken partition dropping a lossless packet as a multicast drop, a failed packet giving its ids back, ids near their limits under traffic, and the id registers.
   * - ``test_multicast_sr``
     - SR-4 with lossy broadcast at 37.2 Mpps beside line-rate lossless unicast (no lossless drop, ``enq_ready`` never low) and SR-3, lossless broadcasts to eight paused ports with the id headroom of the specification's formula (XOFF at the exact broadcast, no drop, every packet delivered after the pause).
   * - ``test_multicast_fifo``
     - SR-4 with lossless broadcast at line rate beside line-rate lossless unicast (XOFF on ids while replication falls behind, no drop anywhere, ``enq_ready`` never low), hundreds of packets held in the replica FIFO behind unicast, a port taken down with replicas still in the FIFO, reset with the FIFO deep.
   * - ``test_counters``
     - Every per-queue counter against the model at quiet points in random traffic; a directed case of every drop cause (threshold, ECN drop and mark, lossless, replica ids short in a lossy and a lossless group, bad length, discard, cell count and sop inside after admission, port down and outside the mode on unicast and multicast masks, aged heads, a flush that counts nothing, storm drain and storm drops, the drain of a port taken down); DR-5 with eight queues updated by one packet; reads racing the updates, refused writes, watermarks.
   * - ``test_watchdog``
     - A pause storm on one class beside line-rate lossy traffic (the requirements' corner case): storm within its timeout, the lossy rate kept, no other lossless drop, recovery; a pop restarting the timer, the watchdog off and shadowed, storm timing and its end. Multicast masks holding a port in a pause storm: replicas kept and storm drops counted.
   * - ``test_incast_partition``
     - The 7:1 incast of ``test_incast`` at 1 m, 100 m, 1 km and 10 km with the buffer partitioned in the ingress view: the largest ingress pool the rule allows, the egress pool at ``NUM_CELLS``, lossy background filling the pool to the cell. No lossless drop, every lossless packet out, ``alloc_valid`` never low.
   * - ``test_partition_fill``
     - The buffer filled to the partition by lossy and lossless traffic in 2x100G with every class held: every decision against the model, both drop kinds seen, ``alloc_valid`` never low; a pool committed above the partition must run the allocation port dry; queue minimums kept full while their queues drain, with the term T at its largest.
   * - ``test_multicast_admission``
     - Replicas marked and dropped on their own queues' ramps against a 4-sigma bound per queue and per quarter of the ramp, joint marks of replica pairs, every outcome against the per-port LFSR lanes; the kept set, R = 1 and R = 0 after the ramps, per-queue counters; lossy multicast never taking ``EGRESS_USED`` past ``EGRESS_POOL`` and keeping replicas lowest port first, lossless multicast keeping every replica.
   * - ``test_admission_rules``
     - ECN ramps with ``ECN_KMAX`` at or below ``ECN_KMIN`` (a step), and packets in every cycle around ``PORT_ENABLE`` writes that enable and disable ports, unicast and multicast.
   * - ``test_ecn_step``
     - The ECN step at ``ECN_KMIN`` when ``ECN_KMAX`` is not above it, directed.
   * - ``test_sched_full_port``
     - The 2% target with all eight queues of a port overloaded: a strict queue shaped to a tenth of the port, two guaranteed queues and five DWRR queues, over 50 guarantee periods of one round each. CI runs 2x100G at weights 1 to 4; 4x50G, 8x25G and weights up to 128 run only with ``LTM_LONG=1``.
   * - ``test_aging_port_down``
     - Aging on a port taken down while its paused queues hold packets, in 8x25G and 2x100G, with aging off, never reached, reached during the drain and passed before the port down: each packet counted once, aging pops before the write as aged and the drain's removals as port down, ``CNT_AGED``, drained status, pointer conservation and the port back up.
   * - ``test_pfc_commit``
     - ``PFC_QUANTA`` and ``PFC_REFRESH`` changed by commits while three 8x25G ports have a priority in XOFF, in both write orders, one port alone, values written back and ports without XOFF: the frame exactly two cycles after the commit with the new quanta, the refresh from it, and a link partner that stays paused throughout.
   * - ``test_maint_release``
     - The multicast hold against an egress side that returns a multicast address in every cycle from a backlog of about 580, with multicast leaving in every slot it can. In 2x100G a paused queue of single-cell replicas is flushed while another ages and failed packets' chains wait behind it; in 4x50G a port is taken down; in 8x25G three-cell replicas are flushed beside two unicast ports, so that a hold stops a replica in mid-packet; and the block is reset in mid-hold. ``FLUSH_DONE``, the aged removals and ``PORT_DRAINED`` come within the walker bound with M taken at the ports, every hold lasts at most M + 8 cycles and starts only after 16 multicast returns, the unicast ports send through each long hold, the egress side and the walker return the two copies of one cell in consecutive cycles, ``FLUSH_DONE`` returns while other copies of flushed cells are still at egress, and every cell and replica id comes back.
   * - ``test_reset_partition``
     - The buffer filled from reset in 2x100G with nothing written but the port enables, one port paused and the other read by an egress side that keeps every return. Lossy traffic of every group fills the pool to one jumbo packet below its reset size, forty jumbo packets that fail at their last beat follow back to back, more than admission's hand-off and the walker can hold, so ``enq_ready`` falls with the term F of the partition in use, and more traffic fills the pool to the reset ``INGRESS_POOL``. ``alloc_valid`` never falls, admission drops what does not fit, every decision and count matches the model, and every cell comes back.

The cases of the cell ownership model that the built design can show are tests of their own in ``test_ownership_cases``: a second failure while the walker is busy with a partial chain (``enq_ready`` holds the beat), and cells returned the cycle after they leave with only a few cells in circulation, which needs every link read before the cell is freed. The pipeline model's three counterexamples are directed cases of ``unit.queue_link``.

Two-lane build
--------------

The two-lane build runs its own checks. Lint and the synthesis front end cover the full and the reduced two-lane build (``make lint``, ``make elab``). The unit testbenches of the cell pool, the queue link manager, the replicator, the port calendar, the scheduler, the register block, the PFC generator and the watchdog, and admission's cocotb testbench, have two-lane cases that run on the full two-lane build with ``make unit-tl-<name>``. The two-lane top-level modules ``dv/top/test_tl_*.py`` run on the full two-lane build with ``make top-tl-<module>``, on the simulator only. The environment reads the build from the top's port widths, drives each ingress port's packets on lane p mod 2 (or on the wrong lane on purpose), watches each half's read addresses and returns addresses on both release lanes. Its model decides first beats in acceptance order with lane 1's rule and appends in last-beat order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit cases
     - What they check
   * - ``unit-tl.cell_pool``
     - The ownership model's four counterexamples, both egress lanes releasing one cell in one cycle for R = 2 to 8, forwarding back to back, the last free cell going to stream 0, the multicast hold in both halves, and overload with every cell dropped, where both streams allocate and both internal ports free a cell in every cycle.
   * - ``unit-tl.queue_link``
     - The pipeline model's counterexamples, appends of both lanes meeting pops of queues holding zero or one packet, both lanes appending to one queue every cycle while it is popped every second cycle, cell links written into one half or both, random traffic, and a queue driven round its append stamps. In that case both lanes append singles and pairs, pairs are staged for the pop of the one-packet queue, and the queue is popped every second cycle. Before each wrap the queue grows and one lane alone takes the last 256 stamps, so its heads are popped while the other lane's head has already wrapped. The testbench counts these pops across the wrap from its own append numbers and fails if it sees none. ``make unit-tl-queue_link`` appends 65,537 packets to one queue for one wrap and sees 255 such pops, all taking lane 0. ``make unit-tl-reduced-queue_link`` runs four wraps and sees 1,026, 513 taking each lane. With ``older`` comparing stamps as plain numbers on a copy of the tree (T6 below), both targets fail at their first wrap.
   * - ``unit-tl.mc_replicator``
     - Both lanes replicating at once, two returns and two reserves in one cycle, a lane-1 packet dropped because of lane 0's charge, one ready id shared by two waiting lanes, and every id handed out with no returns and then refilled.
   * - ``unit-tl.port_calendar``, ``unit-tl.scheduler``
     - Both halves in 4x100G and 8x50G, with the two-port and four-port sequences over each half's own ports.
   * - ``unit-tl.csr``, ``unit-tl.pfc_gen``, ``unit-tl.watchdog``
     - Mode codes, the wrong-lane status, counter and interrupt, two decisions per cycle into one queue's counters, two arrivals per cycle into the PFC generator, and pops from both halves.
   * - ``unit-tl.admission``
     - Twenty-one cases against the testbench's own model: decisions in acceptance order with lane 1's rule for the shared counts and the exact reserved split, lane-0 packets dropped before the threshold rules and their multicast id counts beside lane 1, wrong-lane drops, stalls holding both lanes, decisions in acceptance order while drops and failed packets stall admission, two ECN draws per cycle, two pops and four releases per cycle, replica ids per lane, lane 1's free-id rule on each side of its edge beside a lane-0 packet to eight ports with 7 to 24 free ids (the count stops at 16), PFC arrivals per lane, five random profiles, PFC arrivals only with a charge and with the whole id room when no ids are in use (under stalls), id headroom given back by a failed multicast packet, and the shared id pool after another group's charge or failure in the cycle before. The testbench drives the free id count up to 16.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - What it checks
   * - ``test_tl_throughput``
     - 20,000 cycles of back-to-back single-cell packets on both lanes in 4x100G and 8x50G: each lane takes one beat and each half emits one cell per cycle, ``enq_ready`` never low.
   * - ``test_tl_same_queue``
     - Two appends per cycle to one queue while its port drains at line rate, appends meeting pops of the one-packet queue, two lanes into one queue every cycle with queue order equal to append order, and a packet on the wrong lane (dropped, ``WRONG_LANE`` status and counter).
   * - ``test_tl_ecn``
     - Two packets of one cycle to one port draw ECN independently, each outcome checked against the model's LFSR values (TL-4).
   * - ``test_tl_random``
     - Random traffic over both lanes in both modes with backpressure, pointer conservation and the pool counters against their recomputed sums.
   * - ``test_tl_reset``
     - Reset of the block alone in mid-traffic and an access on every port in the first cycle after it, and the reset value of every register of the two-lane build.
   * - ``test_tl_multicast``
     - Multicast across both halves, a packet whose last port goes down mid-replication, and one cell returned on both release lanes in one cycle.
   * - ``test_tl_maintenance``
     - Flush, port down, aging and the watchdog in one half while both lanes append, and the multicast hold with both walkers.
   * - ``test_tl_corners``
     - The five corner cases of the requirements in the two-lane build.
   * - ``test_tl_incast``
     - 7:1 incast into one lossless class in 8x50G with no lossless drop, at 1 m, 100 m, 1 km and the longest whole kilometre whose headroom fits the buffer (8 km in the full build). Every kilometre between them runs with ``LTM_LONG=1``, outside CI.
   * - ``test_tl_hold``
     - The multicast hold raised by each half's walker alone and by both, flushes of multicast queues under an unbroken stream of multicast returns on both release lanes: no multicast cell while a half holds, each hold within M + 8, flush done within the two-lane bound per cell, unicast flowing, and every address back at the end. A case at credit depth 64 returns the held multicast addresses on one lane until all are back, so a hold lasts about its M, beyond what depth 16 allows, and is checked against the depth-64 bound. In ``grant_meets_last_loss_8x50g`` one walker frees short replicas under bursts of about 30 multicast returns on its own lane, with two cycles of unicast returns between bursts, so it reaches its 16th loss in nearly every burst, while the other walker frees jumbo replicas with its lane clear of multicast returns and is granted every few cycles. Then the halves swap. The grant often falls in the cycle of the other walker's 16th loss (``c_grant_meets_rise``), and the hold must rise and stay up for that walker.
   * - ``test_tl_failures``
     - Stream failures on each lane after two or more linked cells, unicast to both halves and multicast whose links reached both halves, two failures in one cycle to one half and to both, lane 1's reserved split beside a lane-0 packet that fails at its own first beat, and a queue's surviving packets in append order beside failures on the other lane. Every case ends with every address back in the pool and each taken once from the allocation streams.
   * - ``test_tl_lane_rule``
     - Sixteen pairs of first beats in one cycle with ``EGRESS_POOL`` at 10 cells and every port held, each decision against the model and the model against the outcomes the interface gives: different queues and one queue with a dynamic limit, lane 0 admitted, dropped at the pool, discarded, failing at its own first beat, and with all or part of its cells reserved by a queue minimum, lane 1 at one cell on each side of the edge.
   * - ``test_tl_fairness``
     - Guarantee plus weighted share of the excess within 2% over 50 rounds, one loaded port in each half, in 4x100G and 8x50G.
   * - ``test_tl_pfc``
     - All eight ingress ports with four lossless priorities each in XOFF through headroom: the frame that sets each port's bits, refresh frames every ``PFC_REFRESH`` cycles with the committed quanta, a frame with new quanta right after their commit, and the frame that clears the vector. Lossless jumbos beyond a group's headroom on each lane, dropped and counted as the model gives.
   * - ``test_tl_shapers``
     - A port shaper in half 0 and a queue shaper in half 1 holding back backlogged queues, each within the bucket bound of the one-lane 4x50G sequence that its half runs, while the other queues fill their ports. A strict class with packets queued is paused in 4x100G and in 8x50G, and no more packets start than the mode's pick limit.
   * - ``test_tl_replicas``
     - Single-cell broadcasts on both lanes to paused ports until every replica id is taken, with both side FIFOs hundreds of packets deep, then one more on each lane dropped for lack of ids. The block is reset while both side FIFOs are deep, and the id registers read their reset values after it.
   * - ``test_tl_admission_rows``
     - Rows of the decision table on both lanes, the packets taking turns between an ingress port of each lane: ECN-capable packets marked and others dropped on a ramp, left unmarked below a step and marked above it, and multicast that loses a port that is down, fails its group check, needs more shared ids than its group has, goes to id or cell headroom and is dropped beyond it, keeps five replicas, has replicas dropped or marked on ECN steps, keeps fewer replicas than passed at the end of the egress pool or none when every queue check fails, or finds the block's id pool too small. Every decision comes from the model, and the event counters are checked against it.
   * - ``test_tl_stream_errors``
     - Every enqueue stream error of ``test_stream_errors`` that 4x100G can show, on each lane: the model's events against the interface's for each case, and the counters and every cell back at the quiet point after it.
   * - ``test_tl_cover_rest``
     - One-lane corners ported to 4x100G and 8x50G: a queue flushed eight times while it is picked in every slot and both lanes append to it, DR-3 on every queue of ports 0 and 1 with the release swept across the aging point, replicas aged in paused queues of both halves, a single-beat packet failing its cell count while it ends a failed packet on each lane, multicast from each lane losing a port in a pause storm, lossless packets failing at their last beat on each lane while cells of their group depart and the group holds headroom, and lossless broadcasts within their id headroom dropped because the id partition is broken and no id is free. Each outcome is checked against the model, and the failure cases end with every address back in the pool.

Beside the one-lane checkers, the two-lane build binds checks of its own: lane 1's decisions against lane 0's largest charge on every shared count and the appends of both lanes in acceptance order (``ltm_adm_pair_check``, ``ltm_adm_lockstep_check``, the properties of the ``formal.adm_pair`` proofs), equal ``enq_ready`` bits, the popped lane of the watched packet, each lane's PFC arrival against the XOFF and XON rule, and ``ltm_cell_link_check``, which asserts at the top that every walker read in either half returns the link that the packet's lane wrote last. ``ltm_queue_order_two_check`` checks every pop against the append order over both lanes, and ``ltm_path_two_check`` follows every cell from its allocation through its lane and half back to the free list (see Formal, Checkers). ``ltm_top_cover`` is bound in both builds and adds ten cover points of the two-lane build (two appends to one queue, the same with a pop, a merge between two heads, both halves emitting, both allocation streams taken, the last offer on stream 0, one cell released on both lanes, two PFC arrivals, two decisions on one port, a wrong-lane packet). ``ltm_adm_cover`` is bound once per lane, each instance on its own lane's decision stage. Lane 0's instance keeps the names of the one-lane build. Lane 1's instance takes the parameter ``LANE`` = 1, so Verilator reports its cover properties under the module name ``ltm_adm_cover__L1`` (for example ``ltm_adm_cover__L1.c_row_admitted``) and its replica counts as the covergroup ``cg_replicas_lane1``, 44 points in all (37 cover properties and seven bins). The covergroups of ``ltm_top_cover`` have mode bins of the two-lane build's own, ``m4x100g`` and ``m8x50g``, and its committed-cell limit is counted against 4 in 4x100G and 3 in 8x50G. The coverage gate of the two-lane build is described under Cover points.

Planned tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Test to add
   * - DR-13, small frames
     - The 7:1 incast with 64-byte frames at the cable lengths the headroom table says fit; ``test_incast`` runs jumbo frames only.
   * - Ownership model cases
     - The tag of a multicast packet's partial chain, a replica appended to a port that is down, and a port taken down mid-packet with reserved cells (the hand-over must carry the cell's index so ``resv`` stays right).

Cover points
------------

The cover points sit in two bound modules beside the checkers, and one in the checker of the walkers' hold. ``ltm_top_cover`` is bound to the top and watches the ports, the interfaces between the units and a few unit signals that the checkers also use. ``ltm_adm_cover`` is bound into admission and watches the decision stage. A case with one bin per mode, priority, tier or cause is a covergroup, and every other case is a cover property. Only the Verilator runs of the top-level tests count them, since the team simulator counts no coverage, so a case that only a unit testbench reaches is counted only where a top-level test reaches it too.

``make coverage`` merges the data files that the ``top-vl-<module>`` runs of ``make check`` write, and passes when at least 90% of the RTL's lines and 90% of its branches are hit and every cover point is hit at least once. Lines and branches left out of the figures are listed in ``dv/coverage_exclusions.txt``, each with the text of its line and its reason, and an exclusion whose line no longer reads that way fails the gate. The report lists every cover point with its hit count.

The two-lane build has a gate of its own in ``make coverage``, with the same targets. A Verilator model of the full two-lane build is built in ``build/top-verilator-tl`` with the same coverage options, the two-lane modules run on it (``make top-vl-tl-<module>``, results ``top-vl-tl.<module>.xml``), and their data are merged in ``build/coverage-tl``. The gate counts the lines and branches of the RTL that the two-lane build elaborates, after the exclusions of ``dv/coverage_exclusions_tl.txt``, and every cover point of the two-lane build, lane 1's admission points among them. ``make coverage-tl`` runs this part alone, and its report ends with the model's build time and each module's run time. The one-lane gate and its exclusions are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Row
     - Cover points
     - Case
   * - ``unit.queue_link``, ``test_same_queue``
     - ``cg_same_queue`` (bins ``one``, ``two``, ``three_or_more``), ``c_pop_meets_refill``
     - An append and a pop of one queue in one cycle, by the packets the queue holds; a pop in the cycle its queue's refill lands. At the top the scheduler counts an append before it picks the queue, so an append meeting a pop of an empty queue is reached only by ``unit.queue_link``.
   * - ``unit.scheduler``, ``test_sched_tiers``, ``test_sched_share``
     - ``cg_pick_tier`` (mode by tier of a pick: strict, guaranteed, DWRR; maintenance pops: flush or drain, aged), ``cg_commit_limit`` (per mode), ``c_queue_shaper_holds``, ``c_port_shaper_holds``
     - Each tier picked in each breakout mode; a slot of a port with packets at its committed-cell limit; a queue held back by its own shaper and by its port's shaper.
   * - ``test_throughput``
     - ``cg_line_rate`` (mode by side)
     - A cell leaving, and a beat accepted, in every cycle of a 1,000-cycle run, in each mode.
   * - ``test_random_traffic``, ``test_interface_rules``
     - ``c_jumbo_sent``, ``c_credit_starved``, ``c_credit_meets_emission``, ``c_credit_over``, ``c_alloc_held``
     - A 36-cell packet sent; a slot lost for credit with packets waiting; a credit pulse and an emission of one port in one cycle; a credit pulse with nothing outstanding; an offered address held under backpressure.
   * - ``unit.cell_pool``, ``test_multicast_pointers``, ``test_registers``
     - ``c_three_frees``, ``c_release_before_init``, ``c_credit_before_init``
     - DR-2: a multicast cell freed at its R-th release, an internal free and a unicast release entering, in one cycle; a release and a credit pulse before ``init_done``.
   * - ``test_reset``, ``test_multicast_fifo``
     - ``c_reset_in_traffic``, ``c_reset_fifo_deep``
     - Reset while cells leave; reset with packets in the replica FIFO's RAM.
   * - ``test_admission_corners``
     - ``c_headroom_at_exhaustion``, ``c_commit_meets_decision``, ``c_xoff_after_commit``
     - No free address while a group has headroom in use; a ``COMMIT`` in the cycle of a decision; a group going to XOFF within 72 cycles of a commit with no arrival for 8 cycles.
   * - Decision table (``test_stream_errors``, ``test_thresholds``, ``test_ecn``, ``test_counters``, ``test_multicast_cases``, ``test_multicast_ids``, ``test_watchdog``)
     - ``c_row_bad_length``, ``c_row_empty_mask``, ``c_row_port_down``, ``c_row_discard``, ``c_row_storm``, ``c_row_threshold_unicast``, ``c_row_threshold_group_mcast``, ``c_row_lossless_unicast``, ``c_row_lossless_group_mcast``, ``c_row_ecn_drop``, ``c_row_no_replica``, ``c_row_ecn_drop_mcast``, ``c_row_group_ids_lossy``, ``c_row_group_ids_lossless``, ``c_row_block_ids``, ``c_row_admitted``, ``c_row_admitted_marked``
     - Every row of the interface document's decision table, in its order, a row that applies to unicast and multicast packets once for each.
   * - ``test_thresholds``, ``test_incast``, ``test_multicast_cases``, ``test_watchdog``
     - ``c_lossless_to_headroom``, ``c_reserved_and_shared``, ``c_mcast_one_port_left``, ``c_mcast_port_down_taken_out``, ``c_mcast_storm_taken_out``
     - A lossless packet charged to headroom; a packet split between the queue minimum and shared; a multicast packet left with one port; a multicast packet admitted after a port that is down or in a storm was taken out of its mask.
   * - ``test_ecn``, ``test_ecn_step``
     - ``c_mark_on_ramp``, ``c_mark_above_ramp``, ``c_no_mark_below_ramp``, ``c_ecn_drop_on_ramp``, ``c_ecn_step_marked``, ``c_ecn_step_below``
     - Marks with a chance between 0 and 1 (on the ramp) and with a chance of 1 (at or above ``ECN_KMAX``), an ECN-capable packet with a chance of 0 left unmarked, an ECN drop on the ramp; with ``ECN_KMAX`` at or below ``ECN_KMIN``, a mark at the step and a packet below it left unmarked.
   * - ``test_multicast_admission``
     - ``c_mcast_replica_marked``, ``c_mcast_replica_ecn_dropped``, ``c_mcast_egress_short``
     - A replica marked on its own queue's ramp; a replica dropped by its own ECN draw while the packet is admitted; a lossy multicast packet keeping fewer replicas than passed their checks because the egress pool takes only the lowest ports.
   * - ``test_stream_errors``, ``test_review_cases``, ``test_multicast_cases``
     - ``c_reversal_meets_departure``, ``c_reversal_with_headroom``, ``c_reversal_gives_ids``, ``c_two_failures_one_cycle``
     - SR-2: a failed packet reversed in the cycle a cell of its group departs, and while its group holds headroom; a failed multicast packet giving its ids back; a first beat that fails its cell count while it ends a failed open packet.
   * - ``test_pfc``, ``unit.pfc_gen``
     - ``cg_pfc_priority`` (``xoff``, ``xon`` and ``refresh`` of each priority), ``cg_pfc_port`` (XOFF on each port), ``c_commit_frame``, ``c_xoff_headroom_below_limit``
     - XOFF, XON and a refresh frame on each priority (at most four are lossless on a port, so the refresh of all eight takes two ingress ports), XOFF on each port; a frame with an unchanged vector right after a commit of new quanta or refresh period; DR-10, an arrival to headroom with shared below its limit.
   * - ``test_multicast_ids``, ``test_multicast_sr``
     - ``cg_replicas`` (bin ``kept[i]`` counts i + 2 replicas), ``c_ids_to_headroom``, ``c_xoff_id_room``, ``c_xoff_id_headroom``, ``c_replica_ids_out``
     - Every replica count; ids charged to id headroom; XOFF held by a shared id room below 8 alone, and by id headroom in use; no replica id free.
   * - ``test_multicast_fifo``, ``unit.mc_replicator``
     - ``c_side_fifo_deep``, ``c_side_ram_read_write``, ``c_side_bypass``, ``c_unicast_beside_replicas``
     - 256 or more packets in the replica FIFO's RAM; its RAM read and written in one cycle; a packet past the RAM into an empty stage; a unicast append while replicas wait.
   * - ``test_flush``, ``test_multicast_cases``
     - ``c_flush_meets_pick``, ``c_flush_meets_append``, ``c_replica_flushed``, ``c_flush_completes``
     - A flush in the cycle of a pick of its queue; an append to a queue with a flush pending; a replica removed by a flush before it is sent; ``FLUSH_DONE`` returning to 1.
   * - ``test_port_down``, ``test_multicast_cases``, ``test_multicast_fifo``
     - ``c_down_mid_packet``, ``c_down_last_replica``, ``c_down_replica_waiting``
     - A port going down with a packet half sent; the last replica of a packet appended to a port that went down mid-replication; a port going down with replicas for it still in the replicator.
   * - ``test_pause``
     - ``cg_pause`` (per mode)
     - ``rx_pause`` raised on a class with packets queued, in each mode.
   * - ``test_aging``, ``test_multicast_cases``
     - ``c_pick_meets_aged_head``, ``c_aged_replica``, ``c_aged_counted``
     - A pick of an aged head, which wins over aging; a replica aged; an aged packet counted.
   * - ``test_watchdog``
     - ``c_storm_entry``, ``c_storm_restore``, ``c_storm_drain``
     - A class entering a pause storm and restored; a storm queue drained by maintenance pops.
   * - ``test_counters``
     - ``cg_queue_event`` (admitted, threshold, lossless, stream, port down, storm, failed, aged), ``cg_adm_event`` (every admission event), ``c_eight_queues_one_decision``
     - Every drop cause counted per queue and every admission event; DR-5, one decision updating eight queues.
   * - ``test_registers``
     - ``c_slave_error``, ``c_irq_raised``
     - A refused access with ``pslverr``; ``irq`` rising.
   * - ``test_maint_release``
     - ``c_hold_rises``, ``c_walker_taken_in_hold``, ``c_hold_stops_mid_packet``, ``c_unicast_in_hold``
     - The multicast hold rising; the walker's held release granted while the hold is up; a port in the middle of a multicast packet that gets its slot with credit and sends nothing because of the hold; a unicast cell leaving while the hold is up.
   * - ``test_tl_hold``
     - ``c_grant_meets_rise`` (two-lane build, in ``ltm_maint_wait_check``)
     - One walker's held release granted in the cycle the other walker loses the count lane for the 16th time, so the hold rises as the first walker's wait ends.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` lists one-line faults of the RTL, each a deliberate test bug, with the old and the new text of its line and the test that should catch it. ``dv/mutants/draw.py`` draws the lines with shuf and takes each fault from a fixed list of operators, and the table's header gives the command and the rule of every draw. ``dv/mutants/run.py`` applies a row to a copy of the tree and runs its test there, after the unmutated test has passed in a copy of its own. A row is killed when its test fails. A build error, a wall-clock time-out or a failing unmutated test is no kill. ``make mutants`` runs every row and is part of ``make check``, and ``make mutant-<id>`` runs one.

A row's test is a unit testbench (``queue_link``), a top-level module (``top.test_flush``) or one case of either (``top.test_flush.flush_with_port_frozen``). With ``unit-tl.`` or ``top-tl.`` in front, the test is a two-lane case of a unit testbench or a two-lane top-level module, and it runs on the two-lane build (``unit-tl.admission.test_tl_id_headroom_cancel``). A row that survives gets a new test case, or an equivalence proof ``dv/mutants/<id>.eqy`` against the unmutated file, or one of the two waivers that the rules allow (M20 and M31 hold them). CI reports a row with a proof as skipped, and ``make mutant-proofs`` runs the proofs outside CI.

Rows M57 to M78 come from the two-lane work. They were drawn with ``--since 2ddbca4`` (release 1.0) over admission with its pair stage, the queue link manager, the cell pool, the register block and ``ltm_top``, from the lines that git blame puts after that commit and the lines of ``LANES > 1`` generate branches, less the one-lane branches. The draw of M57 to M72 still took the else arm of a ``LANES > 1`` branch, which the draw of M73 to M78 leaves out.

The outcomes below are those that ``dv/mutants/run.py`` gave on the current RTL, as ``make mutant-<id>`` runs it, and for the proofs with ``--proofs``, as ``make mutant-proofs`` runs it. A new case was written for each row that survived the case first named, in the two-lane cases of admission's testbench.

.. list-table::
   :header-rows: 1
   :widths: 7 27 12 30 24

   * - Row
     - Line
     - Fault
     - Test
     - Outcome
   * - M57
     - ``ltm_admission.sv:477``
     - zeros_ones
     - ``unit-tl.admission.test_tl_arrivals_only_with_charges``
     - killed by a new case (``test_tl_pfc_arrivals`` missed it)
   * - M58
     - ``ltm_adm_counters.sv:612``
     - plus_minus
     - ``unit-tl.admission.test_tl_shared_counts``
     - killed
   * - M59
     - ``ltm_adm_ids.sv:443``
     - plus_minus
     - ``unit-tl.admission.test_tl_id_headroom_cancel``
     - killed by a new case (``test_tl_random_errors`` missed it)
   * - M60
     - ``ltm_admission.sv:669``
     - const_off
     - ``unit-tl.admission.test_tl_reserved_split``
     - proved equivalent with ``M60.eqy``, then left the table when the alias on its line was removed
   * - M61
     - ``ltm_adm_ids.sv:538``
     - and_or
     - ``unit-tl.admission.test_tl_replica_ids_per_lane``
     - killed
   * - M62
     - ``ltm_adm_ids.sv:510``
     - zeros_ones
     - ``unit-tl.admission.test_tl_arrivals_only_with_charges``
     - killed by a new case (``test_tl_stalls_hold_both`` missed it)
   * - M63
     - ``ltm_adm_ids.sv:473``
     - zeros_ones
     - ``unit-tl.admission.test_tl_replica_ids_per_lane``
     - killed
   * - M64
     - ``ltm_adm_ids.sv:478``
     - plus_minus
     - ``unit-tl.admission.test_tl_id_headroom_cancel``
     - killed by a new case (``test_tl_random_errors`` missed it)
   * - M65
     - ``ltm_adm_ids.sv:386``
     - plus_minus
     - ``unit-tl.admission.test_tl_random_lossless``
     - killed
   * - M66
     - ``ltm_admission.sv:671``
     - const_off
     - ``unit-tl.admission.test_tl_pfc_arrivals``
     - proved equivalent with ``M66.eqy``, then left the table when the alias on its line was removed
   * - M67
     - ``ltm_queue_link.sv:396``
     - drop_not
     - ``unit-tl.queue_link``
     - equivalent, ``M67.eqy``
   * - M68
     - ``ltm_queue_link.sv:288``
     - swap_arms
     - ``unit-tl.queue_link``
     - killed
   * - M69
     - ``ltm_cell_pool.sv:134``
     - and_or
     - ``unit-tl.cell_pool``
     - killed
   * - M71
     - ``ltm_csr_counters.sv:178``
     - zeros_ones
     - ``unit-tl.csr``
     - killed
   * - M72
     - ``ltm_top.sv:315``
     - const_off
     - ``top-tl.test_tl_maintenance.flush_in_one_half``
     - killed
   * - M73
     - ``ltm_adm_ids.sv:484``
     - plus_minus
     - ``unit-tl.admission.test_tl_id_pool_between_groups``
     - killed by a new case (``test_tl_replica_ids_per_lane`` missed it)
   * - M74
     - ``ltm_adm_counters.sv:186``
     - zeros_ones
     - ``unit-tl.admission.test_tl_stalls_hold_both``
     - killed
   * - M75
     - ``ltm_adm_ids.sv:444``
     - plus_minus
     - ``unit-tl.admission.test_tl_id_pool_between_groups``
     - killed by a new case (``test_tl_random_errors`` missed it)
   * - M76
     - ``ltm_adm_ids.sv:378``
     - zeros_ones
     - ``unit-tl.admission.test_tl_replica_ids_per_lane``
     - killed
   * - M77
     - ``ltm_queue_link.sv:134``
     - eq_ne
     - ``unit-tl.queue_link``
     - killed
   * - M78
     - ``ltm_free_list.sv:238``
     - const_off
     - ``unit-tl.cell_pool``
     - equivalent, ``M78.eqy``
   * - M70
     - ``ltm_free_list.sv:205``
     - const_off
     - ``unit-tl.cell_pool``
     - removed, does not build

Formal
------

SymbiYosys proves the buffer core at 16 cells. The build define ``LTM_FORMAL`` sets ``NUM_CELLS`` to 16 and ``NUM_REPLICAS`` to 8, or to 16 with ``LTM_FORMAL_WIDE_IDS`` in the two-lane id list proof so that the free id count can reach its saturation at ``LANES`` x 8, and the RAM wrappers are flops at that size. The undefined data of a read and a write of one entry in one cycle is an unconstrained value in the proofs, so a missing forward fails them. Each proof has a harness in ``formal/`` that instantiates the shipped units and drives their interfaces from free inputs, kept to the rules of the interface document by assumptions. Queue numbers are kept to four (0, 1, 8 and 9, classes 0 and 1 of ports 0 and 1) and the breakout mode is 2x100G. The other 60 queues are in the model but are never appended to or popped. The replicator harness is the exception: it keeps no state per queue, so its appends may name any of the 64 queues and any mask of the eight ports.

Admission has one proof of its own, on the full build, in which every input of ``ltm_admission`` is free and reset is applied in the first cycle and then left free. It backs the input restriction of the equivalence proof of mutant M45.

The two-lane build has seven admission proofs of its own on the full two-lane build, six of them in ``make formal``, in the harness ``ltm_formal_adm_pair``. Five check lane 1's rule of the interface (Two-lane build, Decisions) on the counts that the lanes share, and two check that the lanes move in lockstep. Their properties are the assertions of the bound checkers ``ltm_adm_pair_check`` and ``ltm_adm_lockstep_check``, each a clocked ``assert property`` of one expression, which the harness binds into ``ltm_admission`` unchanged, so simulation and proof check the same statements. ``formal.adm_pair.queues`` found that the interface's table of counts seen by lane 1 stated a higher queue count than the design's rule, which counts lane 0's exact charge when lane 0 admits its unicast packet into lane 1's queue and lane 1's packet still takes reserved cells there. The table was corrected to that rule, and the checker, the models and the directed cases follow it.

Properties are written over a symbolic cell or symbolic packets, free constants that the solver picks, with a small shadow in the harness that follows where the watched item is. Because yosys takes only immediate assertions or a one-expression ``assert property``, the harnesses use immediate assertions. The properties of the pool, queue and replicator proofs also run as concurrent SVA in every simulation (see Checkers below).

``make formal`` runs every proof in ``FORMAL_PROOFS`` (``formal/formal.mk``), one result each (``formal.<harness>.<proof>``), and is part of ``make check``. A proof that fails, is undecided or runs past 15 minutes is a failure. ``make formal-cover`` shows which of the harnesses' main events the depths reach, and ``make formal-faults`` runs the planted faults below (``FAULTS="T1 T2"`` runs those rows only). Neither is part of CI.

Harnesses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Harness
     - Units under proof
     - Played by the harness
   * - ``ltm_formal_pool``
     - ``ltm_cell_pool`` (free list, prefetch, release counts, release arbiter)
     - The ingress and egress sides and the two internal sources. Each allocated cell is given a number of releases R (1 to 8) and gets exactly R, on the egress port with its tag, as a drop (R = 1, uncharged) or from the maintenance walker (charged, or uncharged for R = 1). At most one egress release per cycle, and the internal sources hold an offer until it is taken.
   * - ``ltm_formal_maint``
     - ``ltm_cell_pool`` (release arbiter and multicast hold)
     - The egress side and the two internal sources, with four assumptions. A multicast address is returned only after it was sent, and once, so the returns never outnumber the sends. No multicast cell is sent while the hold is up, which is the dequeue engine's side of the hold and is proved by ``formal.hold.emission``. The internal sources hold an offer until it is taken. Drops are uncharged, as admission sends them. Tags, cells, allocation and the walker's offers are otherwise free. The count of multicast cells sent and not yet returned is 10 bits wide, and the harness sends none past 1,023.
   * - ``ltm_formal_queue``
     - ``ltm_queue_link``
     - Appends of unique node ids (at most ``NUM_NODES`` packets queued, eight in the ordering and state tasks) and pops of a queue that holds a packet, never in two consecutive cycles.
   * - ``ltm_formal_path``
     - ``ltm_cell_pool``, ``ltm_queue_link``, ``ltm_dequeue``
     - Admission, the scheduler and the calendar, on port 0 with queues 0 and 1 only. Each beat takes the cell that the pool offers, and packets are unicast with one or two cells. Pops follow the rules of the dequeue harness, without maintenance pops. Port 0 gets a slot with credit in every cycle, because free slots and credits took the 30-cycle run to 13 minutes, and the dequeue harness covers the stalls. The egress side returns each address once with the tag it was sent with, at any later cycle. There are no drops, partial chains or flushes, so the maintenance walker stays idle.
   * - ``ltm_formal_queue_two``
     - ``ltm_queue_link`` of the two-lane build, half 0
     - Appends on both lanes, of unique node ids, to classes 0 and 1 of ports 0 to 3 (four queues in each half, so half 1's appends pass by), and pops of half 0's queues by the rules above. Descriptors carry free bits only in the first cell and the low four timestamp bits, next to the stamp, and are zero elsewhere.
   * - ``ltm_formal_path_two``
     - ``ltm_cell_pool``, and ``ltm_queue_link`` and ``ltm_dequeue`` of both halves, two-lane build
     - As for ``ltm_formal_path``, with a beat stream on each lane, packets to port 0 (half 0) or port 1 (half 1) with classes 0 and 1, a scheduler and a slot with credit in every cycle for each half, and returns on both release lanes.
   * - ``ltm_formal_deq``
     - ``ltm_queue_link``, ``ltm_dequeue`` (port walkers, maintenance walker, partial chains)
     - Admission, the cell pool, the replicator, the scheduler and the calendar. Packets are built from cells that are free, one beat per cycle, with cell-link writes for every non-first cell. A packet is appended unicast, appended as multicast with two replicas (port 0 at its last beat, port 1 later, each under a free replica id), or handed over as a partial chain. Pops follow the rules above, a non-maintenance pop only while the port's committed cells and the pops in flight are fewer than 4, a maintenance pop only with ``maint_room``. Slots, credits, port state, flush commands and the maintenance walker's release handshake, the multicast hold included, are free. The egress side returns each address once per copy with its tag, and a released cell is used again five cycles after its last release at the earliest.
   * - ``ltm_formal_adm``, bound into ``ltm_admission``
     - ``ltm_admission`` (all three stages, counters and replica ids)
     - Nothing. Every port and interface signal is free, and the checker only reads the S1 and S2 registers.
   * - ``ltm_formal_adm_pair``, bound into ``ltm_admission`` (two-lane build)
     - ``ltm_admission`` (both lanes, all three stages, counters and replica ids)
     - The queue side and the cell pool, with one rule: a pop or a discharge never takes cells or ids that an open admitted packet of the decision stage still holds. Without it the free pops and discharges run a count below zero, where it wraps. Every other port and interface signal is free, and reset is applied in the first cycle and is free after it.
   * - ``ltm_formal_repl``
     - ``ltm_mc_replicator`` (side FIFO, show-ahead stage, replica id free list)
     - Admission and the dequeue engine. Admission reserves 2 to 8 ids, never more than ``available``, appends unicast packets with an empty mask and multicast packets with 2 to 8 ports on ids reserved in an earlier cycle (``rcount_m1`` = R - 1, marks only on ports of the mask, no reserved cells), and cancels only ids it holds unspent. The dequeue engine returns one id per cycle, any id that was appended in an earlier cycle and not yet returned, at any time. That covers a replica flushed right after its append and a port that goes down while its packet is still being replicated, because the replicator has no port state. A symbolic cell heads a new multicast packet only after the last replica of its previous packet has come back.
   * - ``ltm_formal_hold``
     - ``ltm_dequeue`` (port walkers, maintenance walker)
     - Every neighbour, with no assumption. Every input of the dequeue engine is free in every cycle, the multicast hold and ``maint_rel.ready`` included, and so are all 64 queues, all eight ports and the breakout mode. Reset is applied in the first cycle and is free after it, so resets in mid-traffic and in mid-hold are among the traces. We need no rule of the neighbours because the hold term gates emission directly, so the proof holds in every state of the engine. Its cover task (``make formal-cover``, 8 cycles) reaches a multicast cell held back in its slot at cycle 3 and in mid-packet at cycle 5, a unicast cell sent during a hold, and a walker offer of a multicast cell that waits.
   * - ``ltm_formal_pool_two``
     - ``ltm_cell_pool`` of the two-lane build (both allocation streams and offer registers, free list with four push ports, partial release counts, both release arbiters)
     - The same roles as ``ltm_formal_pool`` for both lanes and both halves. A cell gets no more releases in a cycle than it still owes, so two releases of one multicast cell in one cycle (egress and egress, egress and a walker) are legal, and each stream may take its offer in any cycle.
   * - ``ltm_formal_repl_ids``
     - ``ltm_replica_ids`` of the two-lane build (two id lists, lone-id turns, the open count)
     - Admission, both replicators and both dequeue halves. Reservations of 2 to 8 ids that fit ``available`` together, takes of offered ids for packets that reserved them, cancels of reserved ids only, and returns of two different ids on loan.

Proofs
~~~~~~

Times are the elapsed time of each proof in one ``make formal`` run with one job at a time, which took 3 min 15 s in all, model building included, before ``formal.pool.maint_share``, ``formal.adm.fits`` and the replicator proofs were added (each measured alone with ``make formal-<harness>.<proof>``, the replicator proofs while other proofs ran on the machine). Most of the 85 s of ``formal.adm.fits`` is the reading of admission at full size. The times of ``formal.pool.conservation`` and ``formal.path.round_trip`` come from ``make formal-pool.conservation`` and ``make formal-path.round_trip``, run one after the other while other work loaded the machine. The times of ``formal.queue.ordering``, ``formal.queue.state`` and the three dequeue proofs were also measured alone, after the harness changes for them. The times of ``formal.pool.conservation_two`` and ``formal.repl.ids_two`` come from ``make formal-pool.conservation_two`` and ``make formal-repl.ids_two`` on a machine loaded by other work. Beside another proof of ours they took 3 min 19 s and 2 min 24 s. The times of ``formal.queue.ordering_two`` and ``formal.path.round_trip_two`` were taken together, each with its own make target, while other work loaded the machine. The time of ``formal.queue.ordering_wrap`` was taken beside a unit simulation.

.. list-table::
   :header-rows: 1
   :widths: 20 50 15 15

   * - Proof
     - Property
     - Method and depth
     - Time
   * - ``formal.pool.conservation``
     - For a symbolic cell: it is handed out only while free, pushed into the free list only after the last of its R releases and never on both lanes at once, and it is listed exactly once in the free list while free (prefetch FIFO, spill buffer, RAM words, the refill word in flight, never-used words) and never while handed out. Count identity: the free cell count plus the cells handed out is 16. The invariants below are checked for every cell to the same depth.
     - BMC, 25 cycles
     - 1 min 37 s
   * - ``formal.pool.progress``
     - An egress release enters the release-count pipeline in the next cycle, a held drop is taken within one cycle, and a release that is not counted is pushed into the free list two cycles after it enters the pipeline. So a unicast cell released in cycle t is in the free list from t + 3, as the interface document states.
     - k-induction, unbounded (k = 22)
     - 3 s
   * - ``formal.maint.wait``
     - A release held from the maintenance walker is taken within 24 + M cycles, the bound of the interface document (Queue flush and port down), with M the counted egress releases outstanding when the hold rose. The wait is split by cause into cycles lost to a counted egress release before and during the hold and cycles given to drops, which are at most the turn counter. The hold rises exactly when 16 cycles were lost, and during the hold the cycles lost plus the releases still outstanding never exceed M.
     - k-induction, unbounded (k = 40, so the base case reaches a hold, first at cycle 34)
     - 2 s
   * - ``formal.pool.maint_share``
     - The share as the specification now states it: a release held from the maintenance walker is taken within eight cycles that have no counted egress release.
     - k-induction, unbounded (k = 22)
     - 8 s
   * - ``formal.queue.ordering``
     - Every pop returns the packet at the head of its queue in the harness's shadow FIFOs. Two symbolic packets appended to one queue in that order leave it in that order, and the first leaves exactly at its turn, with the descriptor it was appended with. Every popped node was queued. The one-packet queue with an append and a pop in one cycle is among the traces. This is also the queue's progress bound: a packet with k packets ahead of it leaves at the (k + 1)-th pop of its queue, so within 2k + 2 cycles when a pop is offered every other cycle.
     - BMC, 8 cycles
     - 63 s
   * - ``formal.queue.state``
     - The state checks below hold in every cycle, together with the properties of ``formal.queue.ordering``.
     - BMC, 6 cycles
     - 158 s
   * - ``formal.queue.occupancy``
     - Each queue's packet count, plus an append in its staging register, equals the shadow count of its appends minus its pops, and the empty flags follow it.
     - k-induction, unbounded (k = 8)
     - 25 s
   * - ``formal.deq.conservation``
     - A symbolic cell is sent on the egress port or released by the maintenance walker only while its packet is queued or being sent, at most once per replica (R = 1 or 2), and each port sends it exactly at its place in the packet's chain. Nine cycles reach the second cell of a packet (cover ``c_sent_later_cell``, cycle 8).
     - BMC, 9 cycles (bitwuzla)
     - 112 s
   * - ``formal.deq.progress``
     - A port that is up, holds committed cells and gets its slot with credit sends a cell within three such slots.
     - BMC, 16 cycles (bitwuzla)
     - 62 s
   * - ``formal.deq.order``
     - The assertions of ``formal.deq.conservation`` over unicast packets of one or two cells, ports that stay up and no maintenance work (no failed packets, flushes or maintenance pops). Ten cycles let the second cell of a packet leave its port behind an earlier packet of its queue (cover ``c_later_behind``, cycle 9), so the chain-order assertions are exercised on later cells.
     - BMC, 10 cycles (bitwuzla)
     - 86 s

   * - ``formal.adm.fits``
     - From the third cycle after reset, a queue check of S2 that passes on any port means that the egress pool takes one replica (``replica_fits[0]``), whether the beat is valid or not, and before that cycle S2 holds no valid beat. Both compare the packet's cells with the same free count, and the first replica count equals the cells in S1 and S2, which is proved beside it and makes the step inductive. A valid beat first reaches S2 in cycle 6, within the depth (``make formal-cover``).
     - k-induction, unbounded (k = 8)
     - 85 s
   * - ``formal.adm_pair.pools``
     - A lane-1 charge of shared cells fits the ingress pool, and a lossy lane-1 charge fits the egress pool, with lane 0's packet of the same cycle counted at its largest charge: all its cells in the ingress pool, its cells times its ports in the egress pool, and nothing when its first beat is dropped before the storm rule (``a_pair_ingress_free``, ``a_pair_egress_free``). The egress use is the one the decision saw, with the departures that the count takes off one cycle late.
     - BMC, 7 cycles
     - 4 min 45 s
   * - ``formal.adm_pair.groups``
     - A lane-1 charge of shared cells is within its group's dynamic limit on the ingress pool, with lane 0's cells counted in the pool (``a_pair_group_limit``).
     - BMC, 7 cycles
     - 1 min 34 s
   * - ``formal.adm_pair.queues``
     - A lossy unicast lane-1 charge is within its queue's dynamic limit, with lane 0's cells counted as shared where lane 0's packet names the queue, or at lane 0's exact charge when lane 0 is charged to that queue and lane 1's packet takes reserved cells in it (``a_pair_queue_limit``).
     - BMC, 7 cycles
     - 8 min 16 s (``make formal-adm_pair.queues`` beside one simulation, not in a ``make formal`` run)
   * - ``formal.adm_pair.replicas`` (outside ``make formal``)
     - Every kept replica of a lossy multicast lane-1 packet is within its queue's dynamic limit, counted the same way (``a_pair_replica_limit``).
     - BMC, 7 cycles
     - not decided in 15 min
   * - ``formal.adm_pair.ids``
     - A lane-1 packet that takes R replica ids has C0 + R within the free ids, and, when its ids are not in id headroom, the ids in use plus C0 + R within the id pool, where C0 is the number of ports of lane 0's multicast packet of the same cycle (``a_pair_ids_free``, ``a_pair_ids_pool``).
     - BMC, 7 cycles
     - 2 min 52 s
   * - ``formal.adm_pair.ready``
     - Both ``enq_ready`` bits are equal in every cycle (``a_ready_equal``).
     - k-induction, unbounded (k = 8)
     - 1 min 40 s
   * - ``formal.adm_pair.order``
     - Every append on admission's link ports comes one cycle after its lane decided a last beat, and the appends leave in the order in which those last beats were accepted, by cycle and then lane 0 before lane 1 (``a_append_due``, ``a_append_order``). The checker follows up to 8 beats per lane (``a_track_room``, ``a_decided_tracked``).
     - BMC, 12 cycles
     - 3 min 34 s
   * - ``formal.repl.ids``
     - Every appended replica carries a node above the cells (``REPLICA_BASE`` plus its id) and an id that is not on loan. The id list's free count plus the ids on loan is 8, and ``available`` is the smaller of 8 and the ids neither on loan nor reserved. So every id taken comes back to the list exactly once and is offered again.
     - k-induction, unbounded (k = 8)
     - 31 s
   * - ``formal.repl.order``
     - Unicast appends and cell-link writes pass in their cycle. A replica is appended only while one is owed, and in every cycle with one owed, an id offered and no unicast append. A symbolic multicast packet gets its replicas only after every replica owed to the packets ahead of it, exactly one per port of its mask, lowest port first, each to the queue of its port and class with the packet's descriptor and the mark of its own port. Because packets leave the side FIFO in arrival order, every queue gets its replicas in append order.
     - k-induction, unbounded (k = 8)
     - 60 s
   * - ``formal.repl.release``
     - For a symbolic head cell: every replica of its packet carries the packet's replica count, no more replicas than that are appended, all of them are appended once nothing is owed, and the count of returned replicas reaches R exactly once whatever the order of appends and returns. A return stands for the replica's release here (see below).
     - k-induction, unbounded (k = 8)
     - 43 s
   * - ``formal.hold.emission``
     - No cell whose tag has ``mcast`` set is on ``egr_valid`` in a cycle in which ``maint_rel.mcast_hold`` is high. The egress outputs are combinational from the engine's emission and the hold is the pool's flop, so this is the relation in the same cycle, as ``formal.maint.wait`` assumes it. At most one port emits per cycle, and an offer of the maintenance walker's release stays, with its cell, tag and charge, until it is taken. These are the dequeue engine's sides of the assumptions of ``formal.maint.wait``.
     - k-induction, unbounded (k = 6, so the base case reaches a walker offer waiting in its link-read cycle, and the step closes after one cycle)
     - 3 s (``make formal-hold.emission``)
   * - ``formal.path.round_trip``
     - A tracked cell, a free constant, is handed out by the pool only while it is free, sent on the egress port only while its packet is queued and only once, and pushed into the free list only after the egress side has returned it. A second free constant picks a cell of an earlier packet. When the tracked cell's packet is appended to the queue that holds that packet, the tracked cell does not leave before it.
     - BMC, 30 cycles
     - 2 min 31 s
   * - ``formal.pool.conservation_two``
     - The properties of ``formal.pool.conservation`` in the two-lane build, with both allocation streams, both egress lanes and both internal ports. A symbolic cell is handed out only while free and on one stream, pushed into the free list only after the last of its R releases and on one port, and listed exactly once while free (free-list places and the offer register of each stream) and never while handed out. While it is out, the releases it still owes, the releases in flight and the sum of its two partial counts add up to R, and a counted update reads that sum as the pipeline forwards it, with lane 0's update of the same cycle already in it for lane 1. The two partial-count copies of each lane agree. The free count plus the cells handed out is 16.
     - BMC, 24 cycles (ABC ``bmc3``)
     - 1 min 19 s
   * - ``formal.repl.ids_two``
     - The id list of the two-lane build at 16 ids. Every id taken is free, two ids taken together differ, and each id is in exactly one place (on loan, in its list's prefetch FIFO, in a never-used word or in the word being refilled). The free count plus the ids on loan is 16, and ``available`` is the smaller of 16 (``LANES`` x 8) and the ids neither on loan nor reserved. A lane alone in needing an id is offered one whenever a list has one ready.
     - k-induction, unbounded (k = 2, bitwuzla)
     - 70 s
   * - ``formal.queue.ordering_two``
     - Two-lane build, half 0. Two symbolic packets appended to one queue in that order, on either lane and in one cycle or two, leave it in that order, and the first leaves exactly at its turn, with its descriptor and the lane that appended it on ``done_lane``. Every popped node was queued, and every pop reports its node's lane and the popped queue. Each queue's count over both sub-queues and both staged appends is the harness's, its empty flag follows it, and half 1's queues read empty.
     - BMC, 8 cycles (ABC ``bmc3``)
     - 1 min 13 s (``make formal-queue.ordering_two``)
   * - ``formal.queue.ordering_wrap``
     - The properties of ``formal.queue.ordering_two``, with the stamp counter of every queue started from a free value instead of zero, so the 8 cycles can fall anywhere around the stamp wrap.
     - BMC, 8 cycles (ABC ``bmc3``)
     - 1 min 5 s (``make formal-queue.ordering_wrap``)
   * - ``formal.path.round_trip_two``
     - The assertions of ``formal.path.round_trip`` in the two-lane build. The tracked cell is also handed to one lane at a time and sent only by the half of its packet's queue. The earlier packet may be on either lane, and appended in the tracked packet's cycle on lane 0.
     - BMC, 26 cycles (ABC ``bmc3``)
     - 2 min 33 s (``make formal-path.round_trip_two``)

The pool harness also asserts the invariants we wrote for an unbounded proof of conservation, for all 16 cells and not only the watched one:

* Every listed place (a live prefetch slot, a live spill slot, an entry of a RAM word inside the RAM FIFO, an entry of the refill word in flight) holds a cell that is free in the harness and whose word is below the never-used word counter, and no cell is listed at two places (``a_place_free``, ``a_listed_apart``, ``a_fresh_free``).
* A free cell owes no release, has none in flight, is not being pushed and has a zero release count once the sweep is over. A cell that is being pushed is pushed on one lane and owes nothing more (``a_free_idle``, ``a_freeing_last``).
* For a cell that is handed out, the releases it still owes, the releases in flight (an offer held by the harness, the egress port register, the drop and maintenance holding registers, the update stage) and its release count (the RAM entry, or the write in flight) add up to R, and at least one release is still to come (``a_releases_add``).
* Every release in flight carries its cell's R in its tag and is counted exactly when R > 1, at most one update per cycle is counted, and a counted update reads its own cell's count as the pipeline forwards it (``a_update_count``).
* The prefetch FIFO, spill buffer and RAM FIFO pointers differ by their levels, the bounds of the free-list checker hold, and the levels add up to ``free_count`` (``a_listed_total``). Before the sweep ends no cell is handed out and every swept count entry is zero.

We tried to close the induction over this set and did not succeed. The induction step at depths of one, two and four cycles was not decided in 5 to 8 minutes with yices, bitwuzla or boolector, nor at a depth of one cycle in 40 minutes with yices, and ABC's ``pdr`` had proved 34 of the properties after 15 minutes. Runs that take part of the set as assumptions point at the free-list places. The level and pointer invariants alone are proved by induction in 27 s when the rest is assumed, but the listed-place invariants were not decided in 4 minutes even with ``a_listed_apart`` assumed. The invariants hold to the BMC depth, so they stay in the harness.

The two-lane pool harness (``ltm_formal_pool_two``) asserts the same invariants, with the sum of the two partial counts in place of the count, both lanes' releases in flight, the two offer registers among the free-list places, and the two copies of each partial count agreeing. The bounded proof checks them for the symbolic cell only. Because the solver picks that cell freely this covers every cell, and it keeps the model small enough for 24 cycles. The task ``conservation_two_induct`` (outside ``make formal``) states them for all 16 cells and runs k-induction. It does not close. Its first run at k = 2 with yices failed in 35 s on a state whose listed-place tallies and free count had wrapped, so those sums are now wide enough for any state, and the next run was not decided in 15 minutes. At k = 1 bitwuzla then failed in 6 s on a count lane whose update stage read another cell than its own, so the task also asserts lemmas of the count pipeline (each lane's address, its forwarding hits, the RAM output and the last write, and every partial count it takes being the newest). With them the step was not decided in 10 minutes. So ``formal.pool.conservation_two`` stays a BMC.

In the two-lane harness the sweep takes the first 17 cycles and both streams take a cell in cycle 17. Two counted releases of one cell meet in the count lanes in cycle 20 on the two egress lanes, with lane 1 freeing the cell, and in cycle 21 on an egress lane and an internal port, both ways round. A multicast cell is freed by its last release on count lane 1 in cycle 21 and on count lane 0 in cycle 22 (``make formal-cover``). The BMC uses ABC's ``bmc3``, whose time per cycle grows by a factor of about 2.4 from cycle 21 (cycle 22 took 37 s and cycle 23 90 s), so a 25th cycle would take the proof past 5 minutes. smtbmc with yices needed almost four minutes for cycle 21 alone.

``formal.repl.ids_two`` carries one lemma more than the one-lane id proof: the free count of each list plus that list's ids on loan is 8 (``l_list_share_0``, ``l_list_share_1``). With it, bitwuzla closes the induction step at k = 2. Earlier runs without that lemma, or with other lengths or solvers (bitwuzla at k = 1, 4 and 8, yices at k = 1 and 2, ABC's ``pdr``), had not returned after 3 to 10 minutes, although each group of lemmas closed within about a minute with the others assumed. The base case must reach the first cycle after reset, where F24 fails. ``make formal-cover`` reaches every id on loan in cycle 11, and ``available`` back at 16 after ids were taken in cycle 5.

The path harness needs 30 cycles for its main case. The release-count sweep takes the first 17, the first cell is allocated in cycle 17, and the tracked cell, the second cell of a packet queued behind a one-cell packet in the same queue, is pushed into the free list in cycle 29 at the earliest (``make formal-cover``, ``c_round_trip_behind``).

Two attempts at an unbounded proof of the path harness failed. k-induction at k = 10 (smtbmc with bitwuzla) meets a counterexample from an unreachable state within 12 s, because the harness asserts no invariants of the queue link manager and the dequeue engine, and ABC's ``pdr`` had proved none of its four properties after 10 minutes. So ``formal.path.round_trip`` is a BMC of 30 cycles.

The two-lane queue harness proves half 0 only. The halves are one unit with another ``HALF``, and half 1's queues are still appended to, so the half filter is part of the proof. With both halves in the model, ABC's ``bmc3`` needed 105 s of solver time for 7 cycles and yices had not finished the 7th after three minutes, and one half's 8 cycles took 155 s on the same loaded machine. The cover task (``make formal-cover``) reaches two appends to the watched queue in one cycle at cycle 2, the same with a pop of that queue while its table holds one packet at cycle 3, a lane-1 packet leaving right behind the lane-0 packet of its cycle at cycle 3, and a pop that takes lane 1's refilled second at cycle 7. From reset the append stamps do not wrap within 8 cycles. A queue holds at most ``NUM_NODES`` (24) packets and is popped at most every second cycle, so its 64 stamps go round only after about 80 cycles. ``c_stamp_wrap`` and ``c_pair_wrap`` stay unreached in ``cover_two``, and a stamp compare that ignores the wrap passes ``formal.queue.ordering_two``. ``formal.queue.ordering_wrap`` therefore leaves the stamp counters out of reset, under the define ``LTM_FORMAL_FREE_STAMPS`` that only its tasks set, so they start from a free value. An empty queue whose next stamp is s is the state that s appends and pops leave after reset, so each trace of this proof is one that reset can lead to, and the stamps keep their full width. Its cover task (``cover_wrap``, in ``make formal-cover``) reaches two appends in one cycle whose stamps straddle the wrap (``c_pair_wrap``) at cycle 2 and a pop across the wrap with both sub-queues holding packets (``c_stamp_wrap``) at cycle 3. The wrap-blind compare (T6) fails the proof at cycle 4. The k-induction of the harness as it is (the ``ordering_two_induct`` task, outside CI) fails its step at k = 8 within 3 s on ``a_count``, from a state that reset cannot reach, because the harness asserts nothing about the sub-queues' tables, refill pipelines and link RAMs. The one-lane set of such invariants (``formal.queue.state`` below) did not close for one lane, and a two-lane set needs both lanes' sub-queues and the stamps besides, so the proof stays a BMC. ABC's ``pdr`` on the same task had proved 3 of its properties after 8 minutes.

``formal.path.round_trip_two`` is a BMC of 26 cycles. After the 17-cycle sweep, a cell comes back to the free list through each lane and through each half at cycle 25 (``c_lane0``, ``c_lane1``, ``c_half0``, ``c_half1``), and a cell appended behind an earlier packet of the other lane in the same queue is sent at cycle 23 (``c_sent_behind_other``), so the order assertion is reached. Such a cell is back in the free list only at cycle 27 (``c_behind_other``, outside the depth). ABC's ``bmc3`` took 166 s for cycle 25 alone and had not finished cycle 26 after two minutes, and smtbmc with bitwuzla had not finished cycle 26 after four minutes, so a depth of 28 would not fit the five minutes a proof may take in CI.

The queue harness keeps one shadow FIFO per queue, head first, holding up to eight packets, which no run of 8 cycles exceeds. ``formal.queue.state`` checks the queue link manager's state against it in every cycle, as listed in the table below. A wrong table entry or link write fails that proof in the cycle it is written, not only when the packet behind it reaches a pop. For example, a link word written behind the head instead of the tail (F19 below) fails it in cycle 5, while ``formal.queue.ordering`` passes with that fault, because the packet that would read the word does not leave within 8 cycles. Each cycle of these checks costs far more solver time than the ordering properties alone (cycle 5 takes close to two minutes), so the state run stops at 6 cycles. The link RAM words and refill reads that it checks are first written and read in cycle 6, so only their checks of pending writes and of the table flops are reached.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - State
     - Must hold
   * - Counts and the staged append
     - The count plus a staged append equals the shadow length. A staged append carries the node of the slot at the count.
   * - Head, second and tail flops
     - The head holds slot 0 of a queue that is not empty, the tail holds the last slot in the table, and the second holds slot 1 unless a refill is in flight.
   * - Refill
     - A refill read in flight names the node of slot 0, and the returning word holds slot 1. A refill follows its pop by one cycle and never meets a second refill of the same queue.
   * - Link write
     - A pending link write goes from the node of the second-to-last slot to the last one, with three packets or more in the table.
   * - Link RAM
     - The word of every slot from 1 up, and of slot 0 during a refill read, holds the node of the next slot, unless the write of that word is pending.
   * - Watched packets
     - The first and second watched packets sit in the slots that their pops-ahead counts give, the first ahead of the second. Wherever the first sits (staged, head, second, refill, link write or link word), its descriptor is the one it was appended with.
   * - Uniqueness
     - No node is in two slots, every node in a slot is marked queued, and the node being answered is in no slot.

We tried to make these checks an induction proof of ordering (the ``state_induct`` task, ``mode prove``, outside CI). The base case passes, and the counterexamples of the induction step showed three missing invariants within two minutes each. With the set above the step had not returned after 5 to 10 minutes, with yices at k = 1 and 2, bitwuzla at k = 1, ABC's ``pdr``, and with the shadow cut to four packets. So both queue proofs stay bounded.

The bounded depths are cycles counted from the reset cycle. In the pool harness the release-count sweep takes the first 17 cycles, so 25 cycles leave 8 cycles of traffic. The replicator proofs carry lemmas that tie the harness counts to the replicator's own state: the packets of the side FIFO in order (stage, the RAM read in flight, the RAM), the replicas each still owes, where the watched packet and cell sit in it, and each of the 8 ids in exactly one place (on loan, in the prefetch FIFO, in a never-used word or in the word being refilled). With them the induction step already closes at length 1. The proofs run base case and step at 8 cycles, which is enough for each planted fault below to show as a counterexample from reset. The lemmas were written after BMC with yices had reached only 11 cycles in 90 seconds and ABC's ``pdr`` only its tenth frame in three minutes. The replicator proofs use bitwuzla, where yices took over four minutes on one induction step. For the other harnesses the depths are where the solver time turns steep: the pool harness needed over two minutes for its 26th cycle alone, and the queue harness did not finish its 9th cycle within one minute, with yices, bitwuzla, btormc or ABC's ``bmc3``. The dequeue depths are discussed below. ABC's ``pdr`` on the pool and queue harnesses had not converged after fifteen minutes. Longer runs are not part of any target.

The two-lane admission proofs count cycles the same way. A first beat accepted in cycle 2, the first in which ``enq_ready`` can be high, is decided in cycle 5, and a clocked assertion reports the decision one cycle later, so 7 cycles take in the first row of decisions after reset. That row starts from empty counts with every setting free, so lane 0's largest charge can meet a pool or a limit of any size, but there are no earlier charges, reversals or departures in it. Deeper runs were not tried. k-induction at k = 3 failed in its step on states that reset does not reach, such as an id pool use of 12,283 where there are 8,192 ids and reversals of more ids than their group holds, so an induction proof would need invariants that tie the pool uses to their counts and every count to the open packets' charges. With the group limit in the pool proof, its first row was not decided in 5 minutes with bitwuzla, while each alone closes in a few minutes, so the group limit has a proof of its own. The replicas' queue limits did not decide their first row in 14 minutes with yices (a run stopped at 15 minutes), so ``formal.adm_pair.replicas`` is kept out of ``make formal`` and has no result. The order proof runs 12 cycles so that a stall can hold one lane's beats while the other lane's stage is empty, which fault L2 needs.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* The replicator proofs stop at the replicator's ports. A replica's release is taken at its id return, which the dequeue engine makes when the replica is popped, by a pick or a flush. That each popped replica then releases every cell of its packet once with its tag is the dequeue proof's part, and that the count frees the cell at the R-th release is the pool proof's. The dequeue harness still appends its two replicas itself.
* With 8 ids the id list never fills its prefetch FIFO, so its spill buffer and RAM stay empty in the replicator proofs (a lemma states it). The pool proof covers that path at 16 cells.
* Admission, the scheduler, the port calendar, registers, aging and the watchdog are replaced by free inputs. Reset is applied once at the start, never in mid-traffic.
* The admission proof covers only the property that the M45 equivalence proof needs. Thresholds, replica ids and decisions are checked by the admission testbench, not by a proof.
* The two-lane admission proofs check lane 1's rule only on the first row of decisions after reset, where every count starts at zero and only the settings and lane 0's packet bring a limit near. Decisions on counts that earlier traffic, reversals and departures left are checked by the same assertions in simulation only. Lane 0's decisions, the reserved split, headroom and ECN are not proved.
* Conservation across the whole core is split at the cell pool's ports: the pool harness proves the free list and the release counts against any legal release order, and the dequeue harness proves that the cells it sends and walks are the queued ones. The path harness follows a cell from allocation through a queue back to the free list, but only for unicast packets of up to two cells on one port, without drops, flushes, partial chains or the maintenance walker, and only to 30 cycles.
* A later cell of a packet goes out in cycle 8 at the earliest, and the second cell of a packet that follows another packet of its queue through the same port in cycle 9. ``formal.deq.conservation`` runs 9 cycles with bitwuzla, which reaches the first case. With yices, cycle 8 alone had not finished after five minutes. The second case needs 10 cycles, and with the full harness bitwuzla had not finished cycle 9 after six minutes. So ``formal.deq.order`` runs the same assertions for 10 cycles in a narrowed harness (packets of at most two cells, no multicast, maintenance work or down ports). ``make formal-deq.order_cover`` shows what the narrowed harness reaches. Its replica and maintenance covers stay unreached, so that cover run ends as a failure. ``formal.deq.progress`` runs 16 cycles with bitwuzla. Its k-induction at k = 16, without strengthening invariants, fails in the induction step on a state that reset does not reach.
* ``formal.maint.wait`` takes the dequeue engine's side of the multicast hold (no multicast cell sent while it is up) as an assumption, and ``formal.hold.emission`` proves it on the dequeue engine alone. The two proofs are joined by reading ``ltm_top``, where the hold comes from the pool's flop and the engine's emission goes straight to the ports, not by a proof of the two units together. ``ltm_maint_wait_check`` asserts the same property at the top in every simulation. With the hold taken out of the dequeue engine's emission on a copy of the tree, ``top.test_maint_release`` (its first three cases) fails every case on ``a_no_mcast_in_hold`` and on the bound ``a_wait_hold``. An earlier proof of the pool harness asked for a wait of at most eight cycles, which no design with one count update per cycle and an egress port that is never stalled can meet. It was replaced by ``formal.maint.wait``.

Checkers
~~~~~~~~

The same properties run as concurrent SVA in every simulation, bound in ``dv/check/ltm_ownership_binds.sv``, and for the free list in ``dv/check/ltm_cell_pool_bind.sv``. In simulation the symbolic cell and the two symbolic nodes are drawn with ``$urandom_range`` at every reset.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Checker
     - Bound into
     - Properties
   * - ``ltm_free_list_check``
     - every ``ltm_free_list`` (cells and replica ids)
     - The free list's offer handshake, buffer bounds and level sum, and ``a_alloc_free``, ``a_free_once``, ``a_listed_once`` and ``a_count`` of the pool proof, for every entry where they need no search and for the watched entry where they do. RAM copies of the watched entry are counted as spill words are written and refill words return, because scanning the RAM every cycle would be too slow at 16,384 cells.
   * - ``ltm_pool_release_check``
     - ``ltm_cell_pool``
     - The watched cell is freed exactly two cycles after its last release enters the release-count pipeline, and only then, never on both lanes; an egress release enters the pipeline in the next cycle and a held drop waits at most one cycle (the pool progress proof).
   * - ``ltm_cell_pool_check``
     - ``ltm_cell_pool``
     - Allocation and release handshakes, cells handed out only while free and freed only while out, once per cycle. In the two-lane build, two streams never take one cell, and ``a_count`` of ``formal.pool.conservation_two``: the free count, which holds the offer registers, plus the cells handed out is the pool size.
   * - ``ltm_release_count_check``
     - ``ltm_release_count``
     - Every counted update reads the releases its cell has taken since it was last freed, counted in count-lane order (``a_sum_matches``), and of two updates of one cell in one cycle at most one frees it. In the two-lane build the checker mirrors each lane's partial-count RAM from its write port and checks each partial count apart. An update adds one to its own lane's newest count (``a_partial_own``), a completing update cancels the other lane's newest count, which for two updates in one cycle is lane 0's new one (``a_partial_cancel_0``, ``a_partial_cancel_1``), and every written count plus the other lane's newest count is the releases taken (``a_partial_written``).
   * - ``ltm_replica_ids_check``
     - ``ltm_replica_ids``
     - The properties of ``formal.repl.ids`` and ``formal.repl.ids_two`` over every id: fresh ids, two takes that differ, returns of ids on loan only, the id count, and ``available`` against the reservations with its saturation at ``LANES`` x 8 (``a_available_exact``).
   * - ``ltm_queue_order_check``
     - ``ltm_queue_link``
     - The order, turn and descriptor properties of the queue ordering proof, and the count and empty properties of the occupancy proof for all 64 queues.
   * - ``ltm_queue_order_two_check``
     - ``ltm_queue_link`` of the two-lane build, in ``dv/check/ltm_queue_link_bind.sv``
     - ``formal.queue.ordering_two`` for every pop rather than two watched packets. Each append is numbered in its queue without wrapping, lane 0 before lane 1 in one cycle, and every pop must return the lowest number still queued, from the lane that appended it. The other half's queues read empty. At the end of the run it prints the pops checked, two appends to one queue in a cycle, the same with a pop of the one-packet queue, lane changes between pops of a queue and pops whose heads straddle the stamp wrap.
   * - ``ltm_path_two_check``
     - ``ltm_top`` of the two-lane build, in ``dv/check/ltm_top_bind.sv``
     - ``formal.path.round_trip_two`` for every cell. A cell is handed out only while free and to one lane, sent only while held, and freed only while held and once every address sent has been released. A unicast cell is sent once, by the half of its packet's queue, and a unicast packet leaves after every earlier packet of its queue. At the end it prints the unicast round trips by lane and half.
   * - ``ltm_maint_wait_check``
     - ``ltm_top``, in ``dv/check/ltm_maint_wait_bind.sv``
     - No multicast cell leaves while the hold is up. The hold rises after the walker's held release has lost 16 cycles to counted egress releases, and lasts until its grant. The held release waits at most 23 cycles before the hold and at most 23 + M cycles in all (the bound of ``formal.maint.wait``), with M counted from the multicast addresses on ``egr_cell`` and ``rel_valid``.
   * - ``ltm_adm_pair_check``
     - lane 1's ``ltm_admission_check`` (two-lane build)
     - The properties of the five lane-1 rule proofs, on every decision of every two-lane test.
   * - ``ltm_adm_lockstep_check``
     - ``ltm_admission`` (two-lane build, ``dv/check/ltm_admission_bind.sv``)
     - The properties of ``formal.adm_pair.ready`` and ``formal.adm_pair.order``.
   * - ``ltm_mc_replicator_check``
     - ``ltm_mc_replicator`` (its own bind file)
     - The replicator proofs over every packet with a full shadow of the side FIFO instead of a symbolic packet: pass-through, replica order and descriptor (``a_replica_order``), the node of each replica (``a_replica_form``), its replica count (``a_replica_count``), fresh ids and their returns, the id count and ``available``. Per head cell, no replica is appended beyond the counts of the packets waiting with that cell and no id comes back for a cell with none on loan (``a_cell_owed``, ``a_cell_return``). These add over packets, because the unit testbench reuses head cells freely.

The properties of the dequeue harness are checked in simulation by the existing per-packet cell accounting of the dequeue checker and the top-level tests, not by a checker of their own. The hold proof's main property is ``a_no_mcast_in_hold`` of ``ltm_maint_wait_check``, the single emitting port is ``a_egress_one_hot`` of ``ltm_dequeue_check``, and the held walker offer is ``a_maint_held`` and ``a_maint_stable`` of ``ltm_cell_pool_check``. The invariants that the pool harnesses assert for every cell, apart from the partial counts of the two-lane build, and the four properties of the path harness have no SVA checker either. In simulation the free-list, release and queue order checkers above cover their parts within one unit, and the top-level tests cover the way across units. With planted fault F21, F22 or F23 below applied to a copy of the tree, ``make unit-tl-cell_pool`` fails on ``ltm_release_count_check`` (F22 on ``a_sum_matches`` alone), and with F24 ``make unit-tl-mc_replicator`` fails on ``a_available_exact``.

Planted faults
~~~~~~~~~~~~~~

The faults are deliberate test bugs. Each is a one-line change in ``formal/faults.tsv``, applied by ``make formal-faults`` to a copy of ``rtl/``, ``formal/`` and ``dv/check/`` and run against its proof, which must fail with a counterexample. An undecided proof counts as a missed fault. The RTL has no switch for them.

.. list-table::
   :header-rows: 1
   :widths: 6 44 22 28

   * - Id
     - Fault
     - Proof
     - Outcome
   * - F1
     - The prefetch FIFO offers one pointer twice and skips the next (``ltm_free_list``).
     - ``formal.pool.conservation``
     - fails (BMC counterexample)
   * - F2
     - A multicast cell is freed one release early (``ltm_release_count``).
     - ``formal.pool.conservation``
     - fails (BMC counterexample)
   * - F3
     - A pop of a one-packet queue that meets an append keeps the popped packet at the head and skips the appended one (``ltm_queue_link``).
     - ``formal.queue.ordering``
     - fails (BMC counterexample)
   * - F4
     - An append and a pop of one queue in one cycle count one packet down (``ltm_queue_link``).
     - ``formal.queue.occupancy``
     - fails (base case)
   * - F5
     - The maintenance walker starts a work item from the wrong cell (``ltm_maint_walker``).
     - ``formal.deq.conservation``
     - fails (BMC counterexample)
   * - F6
     - Every port sends the read address of port 0 (``ltm_dequeue``).
     - ``formal.deq.conservation``
     - fails (BMC counterexample)
   * - F7
     - A held drop waits for every egress release (``ltm_cell_pool``).
     - ``formal.pool.progress``
     - fails (base case)
   * - F8
     - A release that is not counted never reaches the free list (``ltm_release_count``).
     - ``formal.pool.progress``
     - fails (base case)
   * - F9
     - The first cell of a packet is never sent (``ltm_port_walker``).
     - ``formal.deq.progress``
     - fails (BMC counterexample)
   * - F10
     - The maintenance walker never gets its turn while drops wait (``ltm_cell_pool``).
     - the property of ``formal.pool.maint_share`` as a BMC of 40 cycles (task ``maint_share_deep``, outside ``make formal``)
     - fails (BMC counterexample at step 29). The unbounded proof only leaves it undecided, because its base case of 22 cycles ends before a run of drops can pass the waiting walker after the 16-cycle sweep
   * - M1
     - The multicast hold never rises (``ltm_cell_pool``).
     - ``formal.maint.wait``
     - fails (BMC counterexample)
   * - M2
     - The hold counts only the lost cycles in which a drop waits too (``ltm_cell_pool``).
     - ``formal.maint.wait``
     - fails (BMC counterexample)
   * - F11
     - The egress pool takes replicas only below its free count, while a queue check passes at it (``ltm_adm_mcast_check``).
     - ``formal.adm.fits``
     - fails (BMC counterexample in cycle 4)
   * - F12
     - A replica appended in the cycle a multicast packet arrives is appended again in the next cycle (``ltm_mc_replicator``).
     - ``formal.repl.order``
     - fails (counterexample at step 4, the owed replicas no longer match the side FIFO)
   * - F13
     - A returned id 0 goes back to the id list twice (``ltm_mc_replicator``).
     - ``formal.repl.ids``
     - fails (counterexample at step 5, ``a_id_count``)
   * - F14
     - Port 7 is dropped from the mask of every multicast packet (``ltm_mc_replicator``).
     - ``formal.repl.release``
     - fails (counterexample at step 3, a stored mask with fewer replicas than owed)
   * - H1
     - The hold term is removed from a port's emission, so multicast cells leave while the pool holds them (``ltm_dequeue``).
     - ``formal.hold.emission``
     - fails (BMC counterexample)
   * - H2
     - The walker withdraws a release offer that was not taken in its link-read cycle (``ltm_maint_walker``).
     - ``formal.hold.emission``
     - fails (BMC counterexample)
   * - H3
     - Every port with credit emits in any port's slot (``ltm_dequeue``).
     - ``formal.hold.emission``
     - fails (BMC counterexample)
   * - F15
     - A pop of a one-packet queue that meets an append keeps the popped packet at the head (``ltm_queue_link``, the line of F3).
     - ``formal.path.round_trip``
     - fails (BMC counterexample, ``a_sent_queued``)
   * - F16
     - A port walker sends the first cell of a packet again in place of the next one (``ltm_port_walker``).
     - ``formal.path.round_trip``
     - fails (BMC counterexample, ``a_sent_queued``)
   * - F17
     - An egress release frees the next cell number in place of its own (``ltm_cell_pool``).
     - ``formal.path.round_trip``
     - fails (BMC counterexample, ``a_freed_returned``)
   * - F18
     - An append to a one-packet queue takes the head from the packet ahead of it (``ltm_queue_link``).
     - ``formal.path.round_trip``
     - fails (BMC counterexample, ``a_order_kept``)
   * - F19
     - The link word of an append is written behind the head instead of the tail (``ltm_queue_link``).
     - ``formal.queue.state``
     - fails (BMC counterexample, cycle 5)
   * - F20
     - A later cell is sent from the address after the cell before it instead of its link (``ltm_port_walker``).
     - ``formal.deq.order``
     - fails (BMC counterexample)
   * - F21
     - Lane 1's partial counts are written with lane 0's new count (``ltm_release_count``).
     - ``formal.pool.conservation_two``
     - fails (BMC counterexample at step 22, ``a_free_idle``, a freed cell keeps a count)
   * - F22
     - Lane 1 misses lane 0's update of the same cell in the same cycle (``ltm_release_count``).
     - ``formal.pool.conservation_two``
     - fails (BMC counterexample at step 20, ``a_update_count`` on lane 1)
   * - F23
     - The completing lane clears its own partial count and leaves the other lane's (``ltm_release_count``).
     - ``formal.pool.conservation_two``
     - fails (BMC counterexample at step 21, ``a_freeing_last``, a cell pushed with a count left)
   * - F24
     - The free id count of the two-lane build saturates at 8 instead of 16 (``ltm_replica_ids``).
     - ``formal.repl.ids_two``
     - fails (base case at step 1, ``a_available``)
   * - T1
     - The pop merge takes the sub-queue whose head has the younger stamp (``ltm_queue_link``).
     - ``formal.queue.ordering_two``
     - fails (BMC counterexample, cycle 4)
   * - T2
     - Two appends to one queue in a cycle advance its stamp by one, so the next append repeats a stamp (``ltm_queue_link``).
     - ``formal.queue.ordering_two``
     - fails (BMC counterexample, cycle 5)
   * - T3
     - A pop of a queue with no packet in its table takes lane 1's staged append ahead of lane 0's (``ltm_queue_link``).
     - ``formal.queue.ordering_two``
     - fails (BMC counterexample, cycle 3)
   * - T4
     - A walker's cell-link read is answered from the other lane's RAM (``ltm_queue_link``).
     - ``formal.path.round_trip_two``
     - fails (BMC counterexample, cycle 24)
   * - T5
     - Every popped packet reports lane 0, so the walker of a lane-1 packet reads lane 0's cell links (``ltm_queue_link``).
     - ``formal.path.round_trip_two``
     - fails (BMC counterexample, cycle 24)
   * - T6
     - The pop merge compares stamps as plain numbers, so across the wrap it takes the younger head (``ltm_queue_link``).
     - ``formal.queue.ordering_wrap``
     - fails (BMC counterexample, cycle 4, ``a_first_desc``)
   * - A1
     - Lane 1 leaves lane 0's packet of the same cycle out of the ingress pool when its beat enters S2 (``ltm_adm_pair``).
     - ``formal.adm_pair.pools``
     - fails (BMC counterexample, ``a_pair_ingress_free``, step 6)
   * - A2
     - Lane 1 leaves lane 0's packet of the same cycle out of the shared counts of its queues (``ltm_adm_pair``).
     - ``formal.adm_pair.replicas``
     - fails (BMC counterexample, ``a_pair_replica_limit``, step 6)
   * - A3
     - Lane 1 counts no replica ids for lane 0's multicast packet of the same cycle (``ltm_adm_pair``).
     - ``formal.adm_pair.ids``
     - fails (BMC counterexample, ``a_pair_ids_free``, step 6)
   * - G1
     - The fault of A1, against the group limit (``ltm_adm_pair``).
     - ``formal.adm_pair.groups``
     - fails (BMC counterexample, ``a_pair_group_limit``, step 6)
   * - Q1
     - Lane 1's unicast queue check leaves out lane 0's packet of the same cycle when its beat enters S2 (``ltm_adm_pair``).
     - ``formal.adm_pair.queues``
     - fails (BMC counterexample, ``a_pair_queue_limit``, step 6)
   * - L1
     - Lane 0 takes beats before the cell pool has finished its sweep (``ltm_adm_parse``).
     - ``formal.adm_pair.ready``
     - fails (base case, ``a_ready_equal``, step 2)
   * - L2
     - Each lane's skid takes only its own beats, so the lanes' rows drift apart in a stall (``ltm_adm_parse``).
     - ``formal.adm_pair.order``
     - fails (BMC counterexample, ``a_append_order``, step 11)

``python3 formal/faults.py formal/faults.tsv build/formal/faults A1 A2`` runs the named rows alone.

``formal/vcd_rows.py`` prints chosen signals of a counterexample trace, one line per cycle, for example ``python3 formal/vcd_rows.py build/formal/faults/M1/run/engine_0/trace.vcd u_cell_pool.maint_held u_cell_pool.grant_maint``.
