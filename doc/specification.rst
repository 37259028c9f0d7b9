Ludza-TM specification
======================

Ludza-TM keeps the books for the 4 MiB shared packet buffer of a 200 Gb/s switch port group. It hands free 256-byte cell addresses to the ingress pipeline, links the cells of each admitted packet into a chain, links packets into 64 FIFO queues, schedules the queues onto two to eight egress ports, hands read addresses to the egress side and takes every address back once the cell has been read. The packet SRAM and its crossbars are outside the block. What is seen at the ports and registers is specified in the interface document; this document explains how the block works inside, for a designer joining the team.

Design
------

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Reduced build
   * - Cells (``NUM_CELLS``)
     - 16,384 (14-bit pointer)
     - 2,048 (11-bit pointer)
   * - Replica ids (``NUM_REPLICAS``)
     - 8,192
     - 1,024
   * - Egress and ingress ports
     - 8 and 8
     - 8 and 8
   * - Classes and priority groups per port
     - 8
     - 8
   * - Queues
     - 64, queue = port x 8 + class
     - 64
   * - Largest packet
     - 9,216 bytes, 36 cells
     - same

The plan had 4,096 replica ids. They were doubled because lossless multicast now needs id headroom for its pause round trip (SR-3), and 4,096 ids covered only three such groups at 1 m of cable (see Priority flow control). The reduced build is the one placed and routed. It is selected by the ``LTM_REDUCED`` define (``rtl/ltm_reduced.f``). The full build is the product and is the one synthesized and timed.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Holds
   * - Cell pointer manager
     - ``ltm_cell_pool``
     - packed free list, prefetch FIFO, release counts, release arbiter
   * - Queue link manager
     - ``ltm_queue_link``
     - queue table, packet link RAM, cell link RAM
   * - Admission and accounting
     - ``ltm_admission``, ``ltm_adm_parse``, ``ltm_adm_check``, ``ltm_adm_mcast_check``, ``ltm_adm_counters``, ``ltm_adm_decide``, ``ltm_adm_ids``
     - enqueue stream checks, decisions, both occupancy views, replica ids per group
   * - Egress scheduler
     - ``ltm_scheduler``, ``ltm_sched_dwrr``, ``ltm_sched_guar``, ``ltm_sched_shaper``
     - per-queue backlog and picks in flight, strict and guaranteed tiers, DWRR deficits, token buckets, maintenance and aging pops
   * - Port calendar and egress credits
     - ``ltm_port_calendar``
     - slot sequence, outstanding credits, port state, drained status
   * - Dequeue engine
     - ``ltm_dequeue``
     - descriptor FIFOs, read address registers, maintenance walker, flushes
   * - Configuration and status
     - ``ltm_csr``, ``ltm_csr_adm_set``, ``ltm_csr_sched_set``, ``ltm_csr_wd_set``, ``ltm_csr_counters``
     - APB registers, shadow and live settings, error status, event counters, per-queue counters, interrupt
   * - Pause-storm watchdog
     - ``ltm_watchdog``
     - a timer per port and lossless class, storm state
   * - PFC generator
     - ``ltm_pfc_gen``
     - XOFF state per priority group, group scan, pause vectors, refresh timers
   * - Head-of-queue aging
     - ``ltm_aging``
     - timestamp tick, judges of queue heads, aged-queue flags
   * - Multicast replicator
     - ``ltm_mc_replicator``
     - unicast pass-through, side FIFO of multicast packets, one instance per enqueue lane
   * - Replica id list
     - ``ltm_replica_ids``
     - free lists of replica ids, count of ids open to admission

The units talk through SystemVerilog interfaces (``rtl/ifc``), each with a modport per unit that uses it. ``ltm_top`` has flat ports and holds the instances and the interfaces. In the two-lane build it also joins the two halves' status for the register block (an OR of their per-port and per-queue flags, and the packet count of the selected statistics queue taken from its half through one register bit, because that count is read one cycle after the selection).

Data structures
~~~~~~~~~~~~~~~

A packet occupies a chain of cells. The cell link RAM holds the next cell of every cell. A packet in a queue is a node of the packet link RAM, and a unicast packet's node id is its first cell, so it needs no extra allocation. Replica nodes of multicast packets take ids above the cells, so node ids are one bit wider than cell pointers or replica ids, whichever is wider (see Multicast replication).

The descriptor (``ltm_pkg::desc_t``) holds the first cell, the length in bytes, the source port and priority group, the multicast flag and replica count, the number of cells charged as reserved on the ingress side, the ECN mark and a 16-bit enqueue timestamp for aging. The packet link entry of node n holds the id and descriptor of n's successor, so appending b behind tail a is one write at a, and a pop is one read.

The queue table is kept in flops. Per queue it holds the head and second descriptors with their node ids, the tail node id and the packet count. A pop hands out the head at once, moves the second up to the head and reads its successor from the packet link RAM to refill the second. The read lands two cycles after the pop, in the cycle of the earliest next pop of that queue, and goes straight to the head if that pop takes the new head. This is why pops of one queue must be at least two cycles apart.

The free list is a circular FIFO of pointers in a single-port RAM, four pointers to a word, so one allocation and two frees per cycle need at most three word accesses in four cycles. A prefetch FIFO feeds the allocation port, and freed pointers go straight into it while it has room. After reset a counter hands out the never-used pointers first, so the RAM needs no initialisation.

The two-lane build keeps the same free list with four frees and two allocations per cycle. Up to four freed pointers go straight into the prefetch FIFO, and the rest gather in the spill buffer until a whole word can be written. With two allocations in every cycle, at most two of the four frees have to pass through the RAM, so it needs at most one word access every two cycles and one port is still enough. A refill may start while the previous word is still on its way, which keeps two allocations per cycle fed from the RAM alone. Each allocation stream has an offer register, filled from the head of the prefetch FIFO with lane 0 first, because an offered pointer has to stay on its stream until it is taken. So when a single pointer is free and both streams are waiting, lane 0 gets it.

Each cell has a 3-bit count of the replicas that have released it, in a two-port RAM. It is zero for every cell not owned by a multicast packet and is cleared by a sweep after reset.

In the two-lane build the count of cell c is kept as two partial counts, one per egress release lane, and the count is their sum modulo 8. Count lane r carries the counted releases of egress lane r and adds one to its own partial count. When the sum shows that this is the R-th release, the cell is freed and lane r writes its partial count as minus the other one, so the sum is back to zero and the other lane's RAM needs no write. For example, with R = 8 and releases split five on lane 0 and three on lane 1, the last release on lane 1 finds 5 + 2 = 7 = R - 1 and writes 3, and 5 + 3 is zero modulo 8. Each lane reads both partial counts, so each partial count has a copy per reading lane, and the sweep clears all four copies.

Queues in the two-lane build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the two-lane build there is one queue link manager per dequeue half (``ltm_queue_link`` with parameter ``HALF``), and it holds only the 32 queues of its half, queue q being in half q[3]. It sees the admitted beats of both lanes, keeps the appends to its own queues and the cell link writes whose ``link_halves`` bit names its half, and serves its half's scheduler and dequeue engine. Every queue is two sub-queues, one per enqueue lane, and lane l appends only to sub-queue (q, l). A sub-queue is exactly a one-lane queue: head and second in flops, tail, count, and the rest in its lane's packet link RAM, with the same refill and link write rules.

Order across the two sub-queues comes from append stamps. Each queue has a stamp counter of ``NODE_W`` + 1 bits (16 in the full build), and each append takes the queue's next stamp one cycle before it reaches the append register. When both lanes append to one queue in a cycle, lane 0 takes stamp s and lane 1 stamp s + 1. A stamp is older than another when their difference, taken modulo 2 to the power of the stamp width, has its top bit set. A queue never holds more than ``NUM_NODES`` packets, fewer than half the stamp range, so two heads of one queue never alias.

A pop of queue q takes the sub-queue whose head in the table has the older stamp. If the table holds no packet of q, it takes the staged append of lane 0, or of lane 1 if lane 0 has none for q. For example, with packets A (lane 0, stamp 7) and B (lane 1, stamp 8) at the heads, a pop takes A, and a pop in the cycle where two appends to an empty queue are staged takes lane 0's. A staged append is always younger than the table's packets of its queue, so the compare needs only the head flops, and the older lane of every queue is formed in parallel before the pop selects it. The popped packet reports its sub-queue's lane on ``done_lane``, which the dequeue engine returns as ``rd_lane`` when it reads the cell links of that packet. Two appends to one queue, and two appends with a pop of a queue holding one packet, all go through in one cycle without a bubble. We checked these rules cycle by cycle in the pipeline model (see Queue link manager pipeline), which found the three counterexamples listed there.

Each half has a packet link RAM and a cell link RAM per lane. Lane l writes only its own pair, and only the half's one pop and one walker read per cycle read them, so every copy keeps one read and one write per cycle. A unicast packet's cell links go to its queue's half, and a multicast packet's to every half that its kept ports reach. The packet link word of the two-lane build is the one-lane word with the stamp added (92 bits in the full build, 83 in the reduced one). The lane is not stored, since the sub-queue gives it. The one-lane build keeps its released RAM widths and has no stamps.

.. list-table::
   :header-rows: 1

   * - Signal
     - Interface
     - Two-lane form
   * - ``app_valid``, ``app_queue``
     - ``ltm_queue_if``
     - one per lane (``[LANES-1:0]``), appends to this half's queues reported in the cycle they reach the table
   * - ``done_lane``
     - ``ltm_queue_if``
     - lane of the sub-queue the popped packet came from, with ``done_valid``
   * - ``rd_lane``
     - ``ltm_cell_link_if``
     - lane whose cell link RAM holds ``rd_cell``, with ``rd_valid``
   * - ``link``
     - ``ltm_link_if``
     - port array of ``LANES`` instances, one per admission lane

A half drives the other half's queues as empty in ``empty``, its ports as empty in ``queues_empty``, their ``head_ok`` low and their ``head_ts`` zero, and reports zero in ``stat_q_packets`` for a queue of the other half. A queue's ``head_ts`` is the timestamp of the head the next pop would take, and ``stat_q_packets`` counts both sub-queues and both staged appends.

RAMs
~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - Unit
     - Type
     - Full size
     - Reduced size
     - Macros of the reduced build
     - Rows used
     - Bits used
   * - Free list
     - cell pool
     - single port
     - 4,096 x 56
     - 512 x 44
     - 4 ``fakeram7_128x64``
     - 512 of 512
     - 44 of 64
   * - Release counts
     - cell pool
     - one read, one write
     - 16,384 x 3
     - 2,048 x 3
     - 1 ``fakeregfile_128x64``
     - 128 of 128
     - 48 of 64
   * - Cell link
     - queue link
     - one read, one write
     - 16,384 x 14
     - 2,048 x 11
     - 4 ``fakeregfile_128x64``
     - 512 of 512
     - 44 of 64
   * - Packet link
     - queue link
     - one read, one write
     - 24,576 x 76
     - 3,072 x 70
     - 48 ``fakeregfile_128x64``
     - 3,072 of 3,072
     - 70 of 128
   * - Replica ids
     - replica id list
     - single port
     - 2,048 x 52
     - 256 x 40
     - 2 ``fakeram7_128x64``
     - 256 of 256
     - 40 of 64
   * - Replica FIFO
     - replicator
     - one read, one write
     - 4,096 x 61
     - 512 x 58
     - 4 ``fakeregfile_128x64``
     - 512 of 512
     - 58 of 64
   * - Replica marks
     - replicator
     - one read, one write
     - 4,096 x 8
     - 512 x 8
     - flops
     - n/a
     - n/a
   * - Per-queue counters
     - configuration
     - one read, one write
     - 128 x 288
     - 128 x 288
     - 5 ``fakeregfile_128x64``
     - 128 of 128
     - 288 of 320

In the two-lane build the free list RAM is unchanged, and the release counts become four RAMs of ``NUM_CELLS`` x 3 (one per writing lane and reading lane), each with one read and one write per cycle.

The reduced build thus holds 68 macros, 6 ``fakeram7_128x64`` and 62 ``fakeregfile_128x64``, and its entries fill 339,968 of their 557,056 bits (61%). Rows used counts the words of the stacked macros that hold entries, and bits used the bits of such a word over the macros side by side. A word of the release counts holds 16 entries and one of the cell link 4, so their bits used are those of the packed entries. The second counter row of each queue holds 240 of its 288 bits. The full build holds 48 ``fakeram7_128x64`` and 465 ``fakeregfile_128x64``.

Every RAM sits behind ``ltm_ram_1rw`` or ``ltm_ram_1r1w``. Arrays of up to 4,096 bits are flops. Larger ones are tiled from the platform's macros, the single-port ones from the single-port macros with the fewest wasted bits and the two-port ones from the 128 x 64 register file. Narrow two-port arrays are packed several entries to a macro word and written through the macro's bit mask, so the 14-bit cell link takes 32 macros instead of 128. Reads take one cycle. A read and a write of the same entry in one cycle return undefined data, and the simulation models return X, so every user forwards and a missing forward fails the tests.

Normal operation
----------------

Enqueue path
~~~~~~~~~~~~

The ingress pipeline takes free addresses from the allocation port, writes the cells and then sends one enqueue beat per cell. Admission is a three-stage pipeline with a skid register on its input. The first stage follows the open packet and checks the beat, finds the queue from the port mask and class and the ingress group from the source port and priority. The second reads the queue's and the group's counters, with the charges of the packets ahead of it forwarded, and compares them with the thresholds. The third decides, charges the whole packet at once and records the charge, which rides with the packet's later beats.

A packet's settings are read from the live register set as its first beat enters the first stage and ride with the beat, so a decision never mixes two sets and a commit needs no handshake with admission. The second stage forms the queue and group counts that the decision will see, with the charge, reversal and departures landing in the same cycle, and evaluates every limit, pool-free and headroom compare at once for both outcomes of a pool borrow and both cases of the reserved split, so only selects follow the sums. The popped queue and the class of a reversed packet come one-hot from registers, so no decode stands in front of the shared counts they read. A dynamic limit is written as count x 128 <= free x 2^c, one sum and a compare. The limits use the pool use after the cycle's charge but before its departures, which keeps a multiplexer and a sum off the tightest path in the block; for one decision a limit can be lower than exact by the cells that leave in that cycle, so it can only drop a packet that an exact limit would admit. The pool-free checks, the reserved split and headroom are exact. Two counters, E and I, keep the shared use of the egress and ingress pools beside the per-queue and per-group counters.

Multicast takes the ports that are down out of the mask in the first stage, and those whose queue is in a pause storm in the decision stage, from storm flags that the second stage registers through the one-hot class so that no lookup stands in front of the decision, and checks the packet's group once with all its cells shared. The second stage checks the queue of the packet's class on every port in parallel, each on its own forwarded counts, so the replica checks add compares beside the unicast ones and no adder in series. A charge or reversal names a port mask and a class, so up to eight queues charged in one cycle are forwarded exactly. The second stage also compares the egress free count with one to eight times the packet's cells, products that the first stage forms from the length. The replica checks all take the free count without the cycle's departures, the one the dynamic limits use, which keeps the reversal and pop terms off these sixteen compares and can only keep fewer replicas. The decision stage keeps the replicas whose queues passed (all of them for a lossless packet) and whose ECN draws did not drop them, and of a lossy packet only as many, lowest port first, as those compares allow. It forms the kept count beside the kept mask, as the smaller of the drawn count and the fitting count, and takes the egress charge from the product of that count, because the charge is forwarded into the second stage's sums of the next packet and a rank chain there would lengthen the tightest path. It sends a packet with one kept replica as unicast, and for two or more charges R replica ids to the packet's group and reserves them against the replicator's registered count of free ids in its decision cycle. A multicast packet that fails before its append is reversed on every kept queue in one step, and its reservation is cancelled one cycle later.

The replica id counts of the groups (``ltm_adm_ids``) are kept apart from the cell counts. While a beat moves into the decision stage, its group's rooms in the shared ids and in its id headroom are formed from the counters and the cancel of that cycle, and the charge the decision stage makes in the same cycle is known too late to be added, so the rooms are formed for each of its nine possible sizes, for a charge to the same group and to another one, and the charge only selects among them. The cancel is split between shared ids and id headroom for every group at once, while the record's group is decoded. The cancel then adds only into the low bits of each gap, and whether the gap lies beyond the range the rooms need is settled from the full gap beside that short sum. The rooms are registered saturated at 8, so the decision only compares the packet's replica count, 4 bits, with them. A pop is registered before it takes its id back from the counts, so a decision sees the returns of pops up to three cycles before it only later, which can only make it see more ids held.

Every packet, unicast or multicast, gets eight ECN ramp positions in the first stage, one for the queue of its class on each port. They are multiplied out into probabilities as the beat enters the second stage, which registers the probabilities, and each is compared in the decision cycle with its own lane of eight LFSR lanes, one per port, so the count that sets the probability is two cycles old. A unicast packet uses the lane of its port. A held beat keeps its probabilities and draws again every cycle, so the draw is always the decision cycle's and eight multipliers serve both paths into the second stage's register. The third stage stamps the descriptor with the aging timestamp and reports each admitted packet's group to the PFC generator with its counts after the charge.

A beat accepted in cycle t produces its link write, append, free or event in cycle t + 4 when nothing stalls. A pop or a discharge in cycle t shows in the counters from t + 2, and the forwarding covers the cycles between.

Admitted beats go to the queue link manager. Every non-first beat writes the cell link of the previous cell, and the last beat appends the packet to its queue. Dropped beats free their cells on the internal release port without touching any counter.

Admission in the two-lane build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two-lane build runs the same admission with two enqueue lanes. Each lane has its own input skid, first stage and decision record, and the two lanes share one second stage and one third stage (``ltm_adm_pair``), the counters and the replica id counts. Ingress port p belongs to lane p mod 2, so the two first beats of one cycle always come from different ports and never share a priority group.

Decisions follow acceptance order: cycle first, then lane 0 before lane 1. Lane 0 is decided exactly as in the one-lane build. Lane 1 is decided in the same cycle and cannot wait for lane 0's outcome, so for the counts that both lanes share it counts lane 0's packet of the same cycle at the largest charge that packet can take, whether lane 0 admits it or not:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Shared count
     - Lane 0's packet as lane 1 sees it
   * - Queue egress count and limit
     - all its cells as shared, where it names lane 1's queue (unicast to that queue, or multicast of that class with the queue's port in its mask)
   * - Egress pool
     - its cells, times the number of ports in its mask for multicast
   * - Ingress shared pool
     - its cells
   * - Replica ids (pool and free ids)
     - the number of ports in its mask, for multicast

The ingress group checks (shared limit, headroom and XOFF) need no such term, because the groups differ. The queue minimum's reserved split of lane 1 stays exact. The second stage checks lane 1's packet twice, once with lane 0's cells added to the reserved count of its queue and once without, and lane 0's outcome selects one of the two in the third stage: the first when lane 0's unicast packet to the same queue is admitted, the second otherwise. For example, with a queue 3 cells below its minimum and two 2-cell packets to it in one cycle, lane 0 takes 2 reserved cells and lane 1 takes 1 reserved and 1 shared, as two decisions in a row would. Which of the two applies is mostly known before the third stage, because a unicast first beat's admission follows from fields that the second stage registers (its stream checks, storms and fit). The second stage registers that part of the select, and lane 0's ECN drop joins it in the third stage, so no chain runs from lane 0's decision logic through lane 1's. The counters then apply both exact charges, so every counter still equals its recomputed sum. The rule can only drop, mark or send to headroom a lane 1 packet near a limit that an exact count would have let through. The PFC arrival of lane 1 reports the ingress pool use with lane 0's packet at the same largest charge.

The egress pool's departures are summed over two pops and two reversals, which does not fit in front of the compares or of the pool's adder at 384 MHz. So the counters take them off the pool's use E one cycle late, and the egress pool-free check of both lanes leaves out the cycle's own departures, as the dynamic limits do in both builds. A packet can therefore be refused by at most the shared cells that leave the egress pool in two cycles, and only near the pool's end. E, and the register that reads it, runs above the sum of the queues' shared counts by the last cycle's departures. The ingress pool-free check, the reserved split and headroom stay exact.

Both lanes move together once a beat is accepted. Either lane's stall holds both lanes' second and third stages and lowers both ``enq_ready`` bits, and a lane takes a beat only while every lane's input skid has room, so appends keep their fixed latency and their lane order. The input skids and first stages hold rows rather than single beats. Whenever any lane offers a beat, every lane's skid takes a row, an empty one where its own lane has none, so the rows of both lanes always sit in the same stage and two beats accepted in one cycle are decided in one cycle. Without the empty rows, a lane whose first stage was empty during a stall would move a later beat up beside the other lane's earlier one. These are all the stalls:

* A lane drops a beat while its drop hand-off to the cell pool is full.
* A lane fails an admitted packet while its failed-packet hand-off is full. A failed packet goes to the maintenance walker of a half that took its cell links, its own lane's half where it can. When both lanes hand one to the same half in one cycle, lane 0's goes first and lane 1's waits in its hand-off.
* The cell pool has not finished its sweep after reset (both lanes are closed).

Line-rate unicast, multicast within the id rules and overload in which every arriving cell is dropped never stall either lane.

Each of the eight ECN LFSRs steps twice per cycle. Lane 0 compares with the first new value and lane 1 with the second, so two packets to one port decided in the same cycle draw independently.

Two pops (one per half), two reversals (one per lane) and four discharge slots (two egress release lanes and two internal ones) reach the counters in one cycle. A reversal and a pop of one queue, or two reversals of one queue, leave the egress pool together from that queue's shared count, and every release to one group in a cycle leaves headroom first together, as in the one-lane build. Replica ids are reserved and cancelled per lane, and lane 1's decision compares its count with the free ids less lane 0's largest id count. Each lane reports its own PFC arrival and its own per-queue counter events and event pulses.

The queue and group watermarks are compared one cycle late in the two-lane build, because the counts after both lanes' charges come too late in the decision cycle for a compare. Each watermark register takes the larger of itself and its counter registers in the next cycle, with the clear strobe delayed by the same cycle, and the statistics read takes the larger of the watermark register and the current count, or the count alone in the cycle after a clear. So the read value is the one the one-lane rule gives, in every cycle.

The in-flight term of the buffer partition counts both lanes: two input skids and first stages, two drop hand-offs and two failed-packet hand-offs, and the addresses held by both allocation streams. The reset value of ``INGRESS_POOL`` scales with the lanes accordingly, ``NUM_CELLS`` - 2 x (32 + 9 + 12 x 36), which is 15,438 cells in the full two-lane build and 1,102 in the reduced one.

Dequeue path
~~~~~~~~~~~~

The port calendar turns the breakout mode into a slot sequence, one port per cycle. In each slot the scheduler makes one decision for that port over its eight queues, in a three-stage pipeline, and the pick pops the queue in the queue link manager one cycle later. The popped descriptor goes to the port's descriptor FIFO in the dequeue engine, to admission, which takes the packet off its queue's counters, and to the scheduler, which charges the length to the queue's deficit.

Each port has one read address register. In the port's slot, if the port has a credit, the dequeue engine emits the next cell of the packet at the head of the port's FIFO and reads that cell's link, which is back before the port's next slot in every mode.

A descriptor popped in cycle t can send its first cell in a slot of its port from t + 2 on. Each port holds at most five descriptors, four in its FIFO and one in its read address register.

The egress side reads each cell and returns the address with its tag. A release in cycle t reaches the free list and the ingress discharge in t + 3, and the address can be allocated again from t + 4. Unicast releases pass a delay line as long as the release-count pipeline, so the free list never sees more than two frees in one cycle, one from each release port (DR-2). A charged release takes its cell off the ingress group's counters.

The two-lane build has four release ports: egress lanes 0 and 1, and one internal port per lane, which takes that lane's admission drops and that half's maintenance walker. Each port frees at most one cell per cycle, so the free list sees up to four frees, and a lane that drops every arriving cell keeps one beat per cycle. The internal port i counts on count lane i, in cycles without a counted release on egress lane i. Two counted releases of one cell in one cycle act as lane 0, then lane 1, so lane 1 sees lane 0's new partial count and exactly one of them frees the cell. Updates in flight are forwarded from the write stage and from the write of the read's own cycle, on either lane. The address of a release in cycle t can be allocated again from t + 5, one cycle later than in the one-lane build, because of the offer registers.

Dequeue halves
~~~~~~~~~~~~~~

The two-lane build makes two dequeue decisions per cycle by building the dequeue side twice. Egress port p belongs to half p mod 2, and so do its eight queues, which are the queues with bit 3 equal to the half. Each half has its own port calendar, scheduler, dequeue engine and aging unit, the same modules with ``HALF`` set to 0 or 1, and each makes one decision, at most one pop and at most one cell emission per cycle over its own ports. The one-lane build has one half that owns every port, and it is the released design cycle for cycle.

A half runs the one-lane sequence with half as many ports as the mode has, so pick limits, pop spacing and credit handling are those of the one-lane modes.

.. list-table::
   :header-rows: 1

   * - Mode (code)
     - Half 0 slots
     - Half 1 slots
     - Sequence of each half
     - Pick limit
   * - 4x100G (1)
     - 0, 2, 0, 2, ...
     - 1, 3, 1, 3, ...
     - 2x100G
     - 4 cells
   * - 8x50G (2)
     - 0, 2, 4, 6, ...
     - 1, 3, 5, 7, ...
     - 4x50G
     - 3 cells

A queue is popped at most every second cycle, because its half's calendar never gives its port two slots in a row. The units keep global port and queue numbers on their interfaces but hold state only for their own ports and queues. In the other half's bits they drive zero, and one in the idle reports. The top ORs the two halves' ``egr_valid``, credit errors, drained flags, flush-done flags and aged-packet events, and takes the packet count of the selected statistics queue from the half that holds it, one cycle after the selection as in the one-lane build. Each half's dequeue engine has its own maintenance walker on its own internal release port. A counted release of either walker that waits too long raises the multicast hold in both halves.

Scheduling
~~~~~~~~~~

A queue is eligible when its appends minus its pops, counting the picks still in the pipeline, are positive, its class is not paused and its port is up. The scheduler keeps this backlog per queue and forwards a pick from the last stage to the first, so in 2x100G, where a port decides every other cycle, a queue the pipeline has just emptied is never picked again.

The DWRR tier gives each queue its weight (1 to 128) times a programmed quantum per round. A round is split into 128 sub-rounds, and a queue of weight w takes part in the w sub-rounds s for which the 7-bit reversal of s is below w, which spreads them evenly. In each sub-round a taking-part queue earns one quantum, deficits carry across sub-rounds and may go negative, and the eligible queues with a positive deficit are served round robin. Because each turn is at most about one quantum, a heavy queue is served in short turns, and a queue that empties while its turn is open does not hand its share to the others.

A few rules settle what the plan left open. A sub-round ends when no eligible queue of the port has a positive deficit, and only queues without credit get the next quantum, so a deficit never exceeds one quantum. A queue that empties loses a positive deficit but keeps a negative one. When every eligible queue is out of credit, the port steps straight to the next sub-round that any eligible queue takes part in, and in the cycle it waits for the new quanta it still picks an eligible queue round robin and charges it, so no slot is wasted. A queue being drained by maintenance pops is never picked by DWRR. Lengths are charged when the popped descriptor comes back, tagged with the tier of the pick (DR-11), so a queue can overrun its deficit by up to two packets, and the minimum quantum of 18,432 bytes keeps that error under 2% over 50 rounds.

Stage 1 forms one candidate vector per tier for the slot's port from registered per-queue flags (shaper sign, guarantee credit, DWRR credit), and stage 2 takes the first tier that has a candidate: a maintenance or aging pop when the port's one-in-eight spacing allows, then the highest strict class, then the guaranteed queues round robin, then DWRR. The four selections run side by side and the registered tier flags only steer the last multiplexer, which keeps the adders of the buckets and credits off the pick path. Each guaranteed queue has a credit that is set to its guarantee plus any overdraft at the start of its port's round period, and a guaranteed pick can overrun it by about three packets, which the next period pays back.

The token buckets hold bytes with 16 fraction bits. They are refilled round robin, one queue bucket per cycle with 64 x ``RATE`` and one port bucket per cycle with 8 x ``RATE``, each capped at ``BURST``, so the long-run rate is exact and a bucket trails an ideal one by less than one refill (2,083 bytes for a 100 Gb/s queue). Refills and charges share one adder per bucket array, and when both hit one bucket in a cycle the cap is applied before the charge. The refill of a bucket and the restart of the round periods happen one cycle after a commit.

A pick is allowed only while the port's committed cells (descriptor FIFO, the walker's remaining cells and the picks in flight) are fewer than the pick-to-emission latency counted in the port's slots (DR-12). A pop comes two cycles after its slot, the popped descriptor one cycle later, and its first cell can leave two cycles after that, so the limit is 4 cells in 2x100G, 3 in 4x50G and 2 in 8x25G (4 in 4x100G and 3 in 8x50G, see Dequeue halves). That is just enough to keep a port busy with single-cell packets. After a pause arrives, the frame in progress and one more leave, or with frames smaller than the limit up to the limit in cells, since packets already committed to the port's FIFO cannot be held back without blocking the port's other classes behind them. ``rx_pause`` is registered once before the pick stage.

Accounting
~~~~~~~~~~

The egress view counts cells per queue, reserved and shared, and drops a packet's cells at its pop, shared first. The ingress view counts cells per priority group, reserved, shared and headroom, and drops each cell at its release: a reserved-tagged cell from reserved, any other from headroom first and then shared. The descriptor records how many of the packet's cells were charged as reserved, and the walker tags exactly those cells (DR-1).

The buffer is partitioned by software, and the rule is given in the interface document (Buffer partition). Every admitted shared cell is charged in both views, and lossless packets skip the egress check, so only the ingress view bounds the cells in use and each cell is counted there once (PR-1). Its shared use I never passes ``INGRESS_POOL``, because a packet is charged to shared only when its shared cells fit in the exact free count, and its headroom never passes ``G_HEADROOM``. The reserved counts need more care. A pop takes a queue's cells from shared first and then from reserved, and the reserved cells it carries stay reserved in the ingress view until their release. So a queue refills its minimum as soon as the pop lands, and the reserved cells in use can exceed the sum of the minimums by the tagged cells popped and not yet released. We keep the invariant that the tagged cells of a queue's packets never exceed its reserved count, which the shared-first rule of the pop preserves, and the in-flight term of the rule carries the popped ones. The reset value of ``INGRESS_POOL`` is worked out in the package from ``NUM_CELLS`` and the in-flight term of the reset settings, so every build comes out of reset inside the partition.

Cells that no view holds are few. A first beat is charged at its decision, with the whole packet, so only the four beats between the enqueue port and the decision stage and the dropped cells on their way back to the free list are uncounted, besides the addresses the ingress side holds and the partial chains of failed packets, whose charge was reversed at the failure. A released cell leaves the counts in the cycle its pointer enters the free list, and a decision sees the discharges of the cycle before it, so no cell is counted free by a check while it is still in use. The egress pool's size matters for nothing but the lossy queue checks. Its use E can exceed ``NUM_CELLS`` through lossless multicast, which charges n cells to every kept queue of the packet, so the counter has three more bits than a cell count. The checks and the register read a copy saturated at the top of the cell count's range, registered beside it, which decides the same because the pool is never larger than the buffer, and which keeps the wide sum off the second stage.

Priority flow control
~~~~~~~~~~~~~~~~~~~~~

The PFC generator keeps one XOFF bit per priority group. Admission reports every admitted packet's group with its cell and replica id counts after the charge, and the generator scans one group per cycle, which admission answers from its counter registers. Both are registered, and the rule of the interface document is applied in the next cycle together with each port's pause vector, so an XOFF shows on ``pfc_xoff`` and ``pfc_send`` two cycles after the packet's decision, five after its first beat was accepted, and an XON by the scan within 65 cycles. The ``pfc_xoff`` register also holds the vector of the port's last frame, so a frame goes out whenever the vector changes, and a 24-bit counter per port, restarted by every frame, sends the refresh once it reaches ``PFC_REFRESH`` while the vector is not zero. A commit that changes a port's quanta or period also sends a frame while its vector is not zero, in the cycle the new quanta reach ``pfc_quanta``. We find the change by comparing the live values in the commit cycle with the quanta output register and a copy of the live period from the cycle before. The partner keeps the quanta of the last frame, so without this frame a longer period could outlast the old quanta.

In the two-lane build admission reports one arrival per lane and cycle, each with its own group and counts, lane 0 first. The generator registers both and applies them in the same rule cycle as the scan, so an XOFF from either lane still shows two cycles after its decision. The two arrivals of one cycle never carry the same group, because their ingress ports differ, so they update different XOFF bits and their order does not matter. A scan of a group that either lane charged in the same cycle is stale and loses to that arrival, as in the one-lane build. For example, with group 19 (port 2) arriving on lane 0 in headroom and group 41 (port 5) arriving on lane 1 below its XON level in cycle t, both changes reach ``pfc_xoff`` at t + 2, and ports 2 and 5 each send a frame in that cycle. The scan still reads one group per cycle, so XON is seen within 65 cycles in both builds.

.. include:: headroom.rst

Special cases
-------------

Enqueue errors
~~~~~~~~~~~~~~

The interface document lists the errors of the enqueue stream. A packet that fails after its decision has its recorded charge reversed in one step, by cell total with the departure rules: the queue view takes the cells from shared first, then reserved, and the group view takes the recorded reserved cells from reserved and the rest from headroom first, then shared. Reversing each recorded field would underflow a counter that a departure had reclassified while the packet was arriving. The cells the packet had already linked go to the maintenance walker as a partial chain, freed without a discharge.

In the two-lane build a first beat whose source port belongs to the other lane is dropped with the wrong-lane event (``EV_WRONG_LANE``), and so is every later beat of that packet. Its cells are released uncharged, and the per-queue counters count it as a stream drop on every port of its mask.

Queue flush and port down
~~~~~~~~~~~~~~~~~~~~~~~~~

Flushes, port down and the partial chains of failed packets share one maintenance popper and one maintenance walker in the dequeue engine. The popper is part of the scheduler's pipeline: in a slot of the queue's own port it pops in place of a pick, at most once in eight slots of a port that is up and in every slot of a port that is down, so pop spacing still follows the calendar and a line-rate queue on the same port keeps its rate (DR-4). The walker has its own cell-link read, used in cycles the port walkers leave free, with one cycle in eight guaranteed, and it frees cells on the internal release port in cycles the drops leave free, again with one in eight guaranteed. The release counts take one counted update per cycle, and the egress release port is never stalled, so a multicast cell that the walker frees with its count (a flushed, aged, storm or port-down replica) can only go in a cycle without a multicast release from the egress side. A stream of multicast releases in every cycle, which the interface allows, would hold the walker and every flush and aged removal behind it for as long as the stream lasts. So the cell pool counts the cycles in which the walker's counted release loses the update to the egress port, and after 16 of them it raises a multicast hold to the dequeue engine. While the hold is up no port sends a multicast cell, even in mid-packet, and unicast cells keep leaving. The egress side can then only return the multicast cells it already has, so its counted releases run out and the walker's release is taken. The hold falls in the cycle after that grant, and the walker's next counted release starts its own count from zero.

We chose the hold over a second count lane. A second lane needs a second read port on the count RAM, which the two-port register-file macros do not have, so it would take a second copy of the 16,384 x 3 RAM, written on every update, for a case that only an unbroken run of multicast returns reaches. The hold costs a counter, a flop and one term in each port's emission.

The bound is given in the interface document (Queue flush and port down). It adds up as follows. Every cycle in which the walker's release waits either has a counted egress release or gives the internal port to a drop, and drops can go ahead of the walker at most seven times (its one-in-eight share). Before the hold there are 16 counted egress releases in its way, and after it at most M, the multicast cells already sent and not yet through the release counts when the hold rose. With the grant cycle that makes 24 + M cycles.

In the two-lane build each half's walker waits only for its own count lane, but either egress lane can carry the multicast cells of both halves. So a hold raised for either walker goes to both halves' dequeue engines, and the bound above holds for each walker with M counting the multicast cells of both halves.

A reset clears the hold with the rest of the control state, and the egress side discards its addresses, so no multicast release is counted against a hold after reset. When the egress side and the walker release the same cell in one cycle, the egress release goes first and the walker's follows, and the release-count pipeline forwards the count between the two updates as for any two releases of one cell in consecutive cycles. Whichever is the R-th release frees the cell.

Port down is a state (DR-7). While a port is disabled its queues are drained by maintenance pops, its descriptor FIFO and the rest of a half-sent packet go to the walker, new packets for it are dropped at admission and anything that reaches it later is freed too. Credits are left alone (DR-9): the egress side returns one credit for each entry it discards. The calendar reports the port drained once its queues, descriptor FIFO, walker, picks in flight and admitted packets in the enqueue path are all empty and its outstanding credits are zero. Until then the registers refuse to re-enable it or to change the breakout mode.

Multicast replication
~~~~~~~~~~~~~~~~~~~~~

The replicator sits between admission and the queue link manager. Unicast appends pass through in their cycle, and each multicast packet waits in a side FIFO of ``NUM_REPLICAS`` / 2 packets, from which one replica is appended, lowest port first, in every cycle without a unicast append, each under its own id from the replica id list (``ltm_replica_ids``). The dequeue engine returns an id to the list when its replica node is popped, by a pick or by maintenance. The release counts of the cell pool free each cell at its R-th release, and a flushed or aged replica releases its cells with the same tag through the maintenance walker, so the count still reaches R. The side FIFO sits in a two-port RAM behind a flop stage of three packets, the head and the two behind it. The stage always holds the next packet when the last replica of the head leaves, because a packet stays at the head for at least two cycles, so packets follow each other without a gap, and a packet that arrives into an empty FIFO bypasses the RAM and gives its first replica in the next cycle. A RAM entry keeps only what the replicas need (61 bits, the replica count is rebuilt from the mask), and the per-replica ECN marks sit in a second RAM at the same address, eight to a macro word, which keeps the main entry within one macro width. A replica's descriptor takes the mark of its own port. The FIFO cannot overflow while admission keeps to the id rules, as every packet in it holds at least two ids, so it has no guard of its own besides an assertion.

In the one-lane build the id list is one instance of the free-list module holding all ``NUM_REPLICAS`` ids. It offers its head id to the replicator, which takes it in the cycle it appends a replica, and each popped id goes back into the list on one of its two push ports. The list also keeps the count of free ids that admission has not reserved, described with the reservations below.

A replica id has a width of its own, ``REPLICA_W`` bits (type ``replica_t``), and the node width ``NODE_W`` is one bit more than the wider of ``CELL_W`` and ``REPLICA_W``. The replicator forms a replica's node id with ``replica_node()`` from the package, which sets the top node bit above the id, and the dequeue engine takes the id back from the low ``REPLICA_W`` bits of a popped node whose top bit is set. Replica node i is entry ``REPLICA_BASE`` + i of the packet link RAM, where ``REPLICA_BASE`` is 2 to the power ``NODE_W`` - 1, and the RAM has ``NUM_NODES`` = ``REPLICA_BASE`` + ``NUM_REPLICAS`` entries. In every build the cells are the wider, so the replica nodes follow the cells with no gap. A build with more ids than cells would leave unused entries between the last cell and the first replica node. Such a build (16 cells and 64 ids) has been elaborated but never simulated or proved.

.. list-table::
   :header-rows: 1

   * - Build
     - ``NUM_CELLS``
     - ``NUM_REPLICAS``
     - ``CELL_W``
     - ``REPLICA_W``
     - ``NODE_W``
     - ``NUM_NODES``
   * - Full
     - 16,384
     - 8,192
     - 14
     - 13
     - 15
     - 24,576
   * - Reduced
     - 2,048
     - 1,024
     - 11
     - 10
     - 12
     - 3,072
   * - Proof (``LTM_FORMAL``)
     - 16
     - 8
     - 4
     - 3
     - 5
     - 24

Admission reserves R ids in the cycle it admits a multicast packet with R kept replicas, and cancels them in one step if the packet fails before its append. The id list keeps the count of free ids that are neither reserved nor handed out, and registers it as ``available``, saturated at what the packets of one cycle can take, ``LANES`` x 8. That is 8 (4 bits) in the one-lane build and 16 (5 bits) in the two-lane build. A reserve or cancel of cycle t shows from t + 1, so a decision needs no forwarding. An appended replica spends an id that was already reserved, so it leaves the count alone, and a returned id adds one. The count is ``$clog2(NUM_REPLICAS + 1)`` bits wide and its signed change per cycle is 6 bits, enough for two reserves, two cancels and two returns. At the proof size the change is the wider, so it is cut to the count width before the add. That is exact, because the count always stays between 0 and ``NUM_REPLICAS``. For the same reason the saturation limit is taken as ``NUM_REPLICAS`` where the pool is the smaller (the two-lane proof has 8 ids), which changes nothing and keeps the limit within the count's width.

Two-lane build
^^^^^^^^^^^^^^

Each enqueue lane has its own replicator (``ltm_mc_replicator`` with ``LANE`` = 0 or 1) and its own side FIFO of ``NUM_REPLICAS`` / 2 packets. A replicator sees only the appends of its own lane and drives only its own lane's link interface, so its replicas go to its lane's sub-queues, in its lane's cycles without a unicast append, lowest port first as before. Nothing else about the replicator changes. The two side FIFOs together never hold more than ``NUM_REPLICAS`` / 2 packets, because they share one pool of ids and every packet holds at least two.

The id list must hand out two ids and take back two per cycle, one per lane and one per dequeue half. The free-list module pops one entry per cycle, so we split the ids over two instances of it by the top id bit: list 0 holds ids 0 to ``NUM_REPLICAS`` / 2 - 1 and list 1 the rest. A returned id goes back to the list that owns it, and each list takes both halves' returns in one cycle on its two push ports, so a list never holds more than its own half of the ids. Each lane is offered an id as follows:

* Both lists have an id ready. Lane 0 is offered list 0's head and lane 1 list 1's, so two takes in one cycle always get different ids.
* Only one list has an id ready. It is offered to the lane whose replicator has a packet waiting. If both have one, it goes to the lane that holds the turn, and the turn passes to the other lane once the holder takes an id this way.
* Neither list has an id ready. No lane is offered one.

The waiting flag (``need`` on the take interface) comes from the side FIFO's registered count, so no path runs from one lane's take to the other lane's offer. For example, when lane 1 has used up list 1 while both lanes still have packets waiting, the two lanes take list 0's ids in turn. A lane that holds the turn but has a unicast append in that cycle keeps it, so the other lane waits for its next idle append cycle and never loses its place for good.

Both lanes decide against the same registered ``available`` of their cycle, and the list accepts a reserve and a cancel from each lane in one cycle. Lane 0 may reserve R0 <= ``available``. Lane 1 counts lane 0's multicast packet of the same cycle at the largest number of ids it can reserve (C0, the ports of its mask), whatever lane 0 decides, and may reserve R1 only if C0 + R1 <= ``available``. So the two reserves of a cycle never exceed the count, and since ``available`` runs to 16, lane 1 is limited by lane 0's packet only when fewer than 16 ids are open. For example, with 12 ids open and a lane-0 packet to eight ports, a lane-1 packet of four replicas finds its ids and one of five is dropped for ids, whatever lane 0 keeps. With thousands open, each lane can take eight. The deciding stage (``ltm_adm_pair``) clamps each lane's view to 8 after taking off C0, because the decision compares the 4-bit replica count with it.

Each free list of the two-lane build holds 1,024 words of four 12-bit ids in the full build and 128 words of four 9-bit ids in the reduced build. By the RAM wrapper's rule that is 8 ``fakeram7_128x64`` per list in the full build and one in the reduced build, the same number of macros as the one-lane list.

Counters and watchdog
~~~~~~~~~~~~~~~~~~~~~

Admission reports each decision one cycle after it, with its length, its kept ports, the kept ports whose packet or replica is marked, and one port mask per drop cause, so every port of the packet's mask counts the packet exactly once. The per-queue counters keep eleven 48-bit counts per queue in two rows of a 128 x 288-bit RAM tiled from five register-file macros, the first six counts in the queue's even row and the other five in its odd row. One row of 528 bits per queue would take nine macros and leave half of every macro empty. A packet removed by a maintenance pop is classed by the state its queue had when the scheduler sampled the drain request, two cycles before the pop: aged, port down (from the register block's own port enables and mode), storm, or a flush that is not counted. Each event is added to a small delta register of its queue, and a pass folds one row per cycle into the RAM by read-modify-write with forwarding of the row written the cycle before, while a counter read takes the pass's slot for the row of its counter and returns the fold's sum after three wait states (DR-5). A fold clears only the delta fields of its own row. The pass visits every row in 128 cycles, and reads, which come at most once in five cycles, can stretch that to 160, so the deltas are sized for 160 cycles of events. Compared with one row per queue, this costs one more bit in each of the two byte fields of every delta (128 flops) and a written flag per row instead of per queue (64 flops). Queue and group watermarks are flops beside admission's counters, updated from the counters' next values in the one-lane build (the two-lane build compares them a cycle later, see Admission in the two-lane build).

The two-lane build reports a decision and a failure per lane and a removal per dequeue half, all in the same cycle, and the counters add them in that cycle, so a read sees both lanes' packets of a cycle together. A queue belongs to one half, so only that half can remove from it, and two decisions and two failures can reach one queue in a cycle (two ingress ports on different lanes sending to the same queue). The fold and the RAM are unchanged, one row per cycle, and the deltas grow by one bit per field. The widths follow from 160 cycles of the worst case, with lengths up to 16,383 bytes because a bad length is counted as dropped bytes too:

=================================  ====================  ================  ================
Delta field                        Events per cycle      One-lane width    Two-lane width
=================================  ====================  ================  ================
enqueued, marked, threshold and    1 per lane            8 bits (160)      9 bits (320)
lossless packets
stream, port-down and storm drops  2 per lane            9 bits (320)      10 bits (640)
enqueued and marked bytes          16,383 per lane       22 bits           23 bits
dropped bytes                      16,383 x (2 per lane  23 bits           24 bits
                                   + 1)                  (7,863,840)       (13,106,400)
=================================  ====================  ================  ================

A port-down or storm drop takes at most one decision per lane plus one removal, and an aged packet one removal, so they fit the widths of the stream and packet fields. The checker on the counters adds every event to its own model of each delta and fails if any delta would pass its width, and the unit testbench drives every cause at full rate on one queue from both lanes at once while reads hold the pass, so the widest case is run on both builds. The extra bit costs 11 flops per queue (704 in all).

Watermarks keep their rule with two charges per cycle. A watermark is compared with the counts at the end of each cycle, after both lanes' charges and the cycle's departures, so a count that only lasts between two charges of one cycle is not a watermark in either build.

The watchdog takes each queue's pops and empty bit from the half that owns the queue, so each half's pops restart only the timers of its own queues, and both halves can restart one timer each in the same cycle.

Admission raises ``EV_WRONG_LANE`` for a packet whose ingress port is bound to the other lane and drops it. The register block counts it in ``CNT_WRONG_LANE`` and sets the ``WRONG_LANE`` status bit, and admission reports it per queue as a stream drop. Event counters add the pulses of both lanes, so two drops of one kind in a cycle add two. The one-lane build has neither the bit nor the counter, so its map reads as before.

The pause-storm watchdog keeps a 24-bit timer per port and lossless class that counts the cycles in which the class is paused, its queue holds a packet and nothing of it is popped. A queue whose timer reaches ``WD_TIMEOUT`` is in a storm: the dequeue engine drains it by maintenance pops like a flushed queue, admission drops its new packets before the threshold rules, and the storm ends once its pause has been clear for ``WD_RESTORE`` cycles.

Aging
~~~~~

``ltm_aging`` keeps the 16-bit timestamp, which advances every ``AGE_TICK`` cycles, and judges queue heads from the stamps that the queue link manager exports from its head flops. The head flops are never left waiting on the RAM, because a pop promotes the second descriptor and the next pop of the queue, two cycles later at the earliest, takes the refill straight into the head, so a queue's stamp is current whenever it holds a packet. The unit judges one queue per cycle in turn plus the queue whose pop has just returned, so a run of aged packets leaves at the scheduler's pace. A queue whose head is older than its class limit is marked due only while no pop of it is requested or in flight. It loses the mark at its next pop request or at a commit, and the scheduler pops it through the maintenance path with tier ``TIER_AGE`` only while no pop of the queue is in its pipeline, so a due mark that refers to a head already picked is never used (DR-3). Aging pops share the maintenance walker's work queue with flushes and wait for the same room. With a tick of at least 64 cycles and a limit of at most 32,767 ticks, an aged head is seen long before its 16-bit age wraps. In the two-lane build each half's aging unit judges only the 32 queues of its half, so every queue is still judged at least once per tick. Both halves count the same timestamp from the same reset and commits, and admission stamps descriptors with half 0's. Each half reports its removed aged packets on its own bit of the aged-packet event.

Reset and initialisation
~~~~~~~~~~~~~~~~~~~~~~~~

The block has one clock domain, so a reset of Ludza-TM resets all of it. Every control register is reset. The RAM contents are not, and nothing reads an entry before writing it, except the release counts, which the sweep clears. During the sweep (``NUM_CELLS`` cycles) the allocation and enqueue ports are held off, releases and credit pulses are ignored and counted, and APB works. A pointer or credit held outside the block when it is reset is void. The ingress side drops the pointers it holds and the egress side discards its entries without returning them, because a pre-reset address returned after reset would enter the free list while the never-used counter hands the same address out again (DR-8).

.. list-table:: Ports during reset, during the sweep and after ``init_done``
   :header-rows: 1
   :widths: 22 26 26 26

   * - Port group
     - ``rst_n`` low
     - Sweep
     - After ``init_done``
   * - Allocation
     - ``alloc_valid`` low
     - ``alloc_valid`` low
     - never-used addresses from 0 up, one per cycle. In the two-lane build the two streams hand them out from 0 up together, and which stream offers which is free.
   * - Enqueue
     - ``enq_ready`` low
     - ``enq_ready`` low, a beat may be withdrawn
     - ``enq_ready`` high from the next cycle
   * - Read address
     - ``egr_valid`` low
     - ``egr_valid`` low
     - all ports disabled until enabled over APB
   * - Credit
     - ignored
     - ignored and counted
     - counted against the depth
   * - Release
     - ignored
     - ignored and counted
     - accepted
   * - APB
     - no transfer
     - works
     - works
   * - ``irq``, ``pfc_*``
     - low
     - ``irq`` from enabled status only
     - as programmed

Model checking
--------------

.. include:: models_ownership.rst

.. include:: models_queue_link.rst
