Cell ownership
~~~~~~~~~~~~~~

``model/ownership.m`` is a Murphi model of how a cell pointer passes between the cell pool, the ingress side, the enqueue path, the queues, the dequeue engine, the egress side and back. Each rule is one message, and the receiver checks the message against what it holds. A release of a cell that is already free, a tag that does not match the cell, a pop that reaches an empty queue or a partial chain with nowhere to go is an error, not a case to ignore. ``make model`` generates the checker with rumur, compiles it with ``-O2 -mcx16`` and runs it in ``build/model``.

Besides the block's own state, the model keeps a ghost count of the owners every cell should have: one from allocation, R while it belongs to a multicast packet of R replicas, and zero once free. Multicast is modelled as planned, with a side FIFO for the replicas after the first. Cells and ports are scalarsets, so rumur folds states that differ only by a renaming.

Counted releases go through the two-lane release counts cycle by cycle. The egress side returns a multicast address on either of two release lanes, at most one per lane and cycle, and the maintenance walker's counted release waits until count lane 0 is free of egress lane 0. A clock rule then runs one cycle of the pipeline: the update stage of both count lanes in lane order, the reads of the new releases, and the writes of the partial counts. Each count lane reads both partial counts and writes only its own, and a read of an entry that is written in the same cycle returns an undefined value, which the update stage may only use once it has been replaced by a forwarded one. The ghost count decides at the update stage whether a release is the last one, and the model checks that the partial counts free the cell at exactly that release.

Size and result
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Item
     - Modelled
   * - Cells
     - 2
   * - Ports and queues
     - 2 ports, one queue each
   * - Packets
     - 1 or 2 cells, unicast or multicast to both ports (R up to 2)
   * - Descriptor FIFO and egress credits
     - 1 descriptor and 1 credit per port
   * - Replica side FIFO
     - 1 entry
   * - Pops in flight per queue
     - 2 (picks and maintenance pops together)
   * - Ingress priority groups
     - 1
   * - Block resets
     - 1, at any point
   * - Release lanes
     - 2 egress lanes and the walker on count lane 0
   * - Partial counts
     - modulo 2, so a packet of R = 2 wraps them as R = 8 does with 3-bit counts

The run finds no error in 613,503 states, with 1,629,713 rules fired, in 118 s of search on the shared build machine. With three cells and the release lanes the search had covered more than 1.65 million states without an error when it was stopped at the five-minute limit, so the model runs with two. Two cells are enough for every collision of the release counts: both replicas of one cell on the two lanes in one cycle, a replica returned by egress beside one freed by the walker, and a cell used again whose partial counts an earlier packet left at values other than zero.

Messages and checks
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Message
     - Moves a cell
     - Receiver checks
   * - Allocate
     - free list to ingress
     - the cell is free
   * - Beat
     - ingress to the open packet, or to the internal release port
     - enqueue stream rules of the interface document
   * - Append
     - open packet or side FIFO to a queue
     - queue table has room
   * - Pop (pick, flush, aging)
     - queue to descriptor FIFO or maintenance walker
     - queue not empty, an aging pop removes the packet it judged
   * - Emit
     - walker to egress side, next link read in the same step
     - the link exists
   * - Release (egress, drop, flush)
     - egress side or maintenance walker to the free list
     - cell not free, tag replica count, ``charged`` and ``resv`` match the cell
   * - Release-count clock
     - a counted release from its lane to the free list
     - a read that collided with a write is forwarded, the cell is freed at exactly its R-th release
   * - Reset
     - every pointer outside the block becomes void
     - nothing returned before ``init_done`` is used

The invariants are that every cell is in exactly one place, or, for a multicast cell, that its references plus its release count equal R, and that the two partial counts of every cell, with writes in flight, add up to the releases taken modulo the count range. Every chain is linked, each queue count equals the cells of its packets, and the group's reserved and other counts equal the charged cells. Liveness requires that every cell can reach the free list again from any state. Rumur's default deadlock check also runs.

We take only one reset. The block is in the same state after every reset, and a second one would let every state reach an empty buffer through it, which would hide a lost cell from the liveness check.

Rules the model had to settle
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These rules are not all stated elsewhere, and the RTL must keep them.

* The partial chain of a failed packet waits in a register until the maintenance walker takes it. While that register is full, a beat that would fail another admitted packet (a first beat inside it, or a wrong count) must wait, so ``enq_ready`` falls. A failure can happen on every beat, and the walker may be busy with a flush for many cycles. The interface document states this case among the reasons for ``enq_ready`` to fall.
* A single-cell packet without ``enq_eop``, or a longer one with ``enq_eop`` on its first beat, fails at its first beat. Its cell goes straight to the internal release port, uncharged, and needs no chain. The same beat can then fail the packet before it and still need only one chain.
* An address the ingress side does not use can go back only in a beat, for example as a single-cell packet with ``enq_discard``. Liveness depends on every allocated address being enqueued.
* A partial chain is freed with a unicast tag and ``charged`` = 0, even for a multicast packet, because no replica was ever appended.
* A multicast cell leaves its ingress group once, at the release that frees it (the R-th), since the group was charged once per cell.
* When a port goes down in mid-packet, the walker hands over its current cell and its index in the packet, not just the remaining cell count. The maintenance walker then tags exactly the first ``resv_cells`` cells of the packet as reserved (DR-1).
* A walker reads the next cell's link no later than it emits a cell, and the maintenance walker reads it before it frees the cell. After the release the cell can be handed out again and its link rewritten.
* A maintenance pop is issued only while the maintenance walker is free, and it reserves the walker, so the popped descriptor always has a place.
* Every admitted replica is appended, whatever its port's state by then, and a port that is down flushes it. Admission reserves room for R-1 replicas in the side FIFO at the decision and drops the packet when there is none. Replicas waiting in the side FIFO count as admitted packets in the enqueue path for the port's drained status.
* Aging pops only a queue with no pops in flight (DR-3). A queue flush may pop while picks are in flight, because the scheduler's backlog counts both kinds of pop.
* A port's flush stays armed while the port is down (DR-7).
* On a reset the ingress side drops its pointers, and the egress side returns nothing after ``init_done``. Releases before ``init_done`` are ignored (DR-8).
* Two counted releases of one cell in one cycle act as lane 0, then lane 1. Lane 1 takes lane 0's new partial count in the same cycle, so exactly one of them frees the cell.
* The lane that frees a cell writes its own partial count as minus the other one, so the sum is back to zero and the other lane's RAMs need no write. A zero instead leaves the sum at the other lane's count, and the cell's next use is freed early or never.
* An update reads each partial count from, in this order: lane 0's update of the same cycle, the write in flight, the write of the cycle in which the RAM was read, and only then the RAM.
* The walker's counted release uses count lane i of its own internal port, and only in a cycle without a counted release on egress lane i. The sweep clears every copy of both partial counts.

Counterexamples
^^^^^^^^^^^^^^^

Each case is the error rumur reports when a copy of the model breaks one rule, shortened by hand. Every case should become a directed test of the block, with the check in the last column.

.. list-table::
   :header-rows: 1
   :widths: 18 47 35

   * - Rule broken
     - Stimulus
     - Outcome
   * - Pre-reset release taken (DR-8)
     - A single-cell packet is emitted on port 1. The block is reset, and the egress side returns the cell before ``init_done``.
     - The cell is put in the free list while the never-used counter will still hand it out, so it is handed out twice. The test checks that the release is ignored and counted and that no address is handed out twice.
   * - Aging with a pick in flight (DR-3)
     - Queue 0 holds A, then B. The scheduler picks queue 0, and before that pop lands the popper finds A aged and pops.
     - The pick takes A and the aging pop removes B, which it never judged. The test checks that aging waits for the pick.
   * - Multicast tag on a partial chain
     - A two-cell packet to ports 0 and 1 is admitted, and a new first beat arrives after its first cell.
     - The chain is freed with R = 2, so the release count waits for a second release that never comes, and the cell is lost. The test checks the free count after the failure.
   * - Hand-over without the index
     - A two-cell unicast packet with one reserved cell is picked. Its first cell is emitted tagged reserved, and the port is disabled.
     - The maintenance walker counts from zero, tags the second cell reserved and takes it off the group's reserved count. The test checks the group counters after the flush.
   * - Second failure while the chain register is full
     - Packet A (two cells) is admitted. The first beat of B fails A, and the first beat of C fails B before the walker has taken A's chain.
     - B's chain has no place and its cell is lost. The test checks that ``enq_ready`` falls and that every cell comes back.
   * - One-shot flush (DR-7)
     - Port 0 is disabled while an admitted two-cell packet for it is still arriving. The flush finds the queue empty and ends, and then the last beat appends the packet.
     - Nothing pops the packet, the port never reads as drained and cannot be re-enabled, and its cells are lost. With every cell stuck the run ends in a deadlock. The test checks that the late packet is freed and the port then reads as drained.
   * - Replica of a down port skipped
     - A single-cell packet to ports 0 and 1 is appended to port 1, and its replica for port 0 waits in the side FIFO. Port 0 is disabled, and the replica is not appended.
     - The cell's release count never reaches 2, so the cell is lost. The test checks that the replica is appended, flushed and the cell freed.
   * - Link read after the emission
     - The first cell of a two-cell packet is emitted and returned by the egress side before the walker reads its link.
     - The cell is free, so the rest of the packet can be reached only through a free cell's link, which a new packet can rewrite. The test returns every cell in the cycle after its emission, with the free list nearly empty, and checks the packets that follow.
   * - Release counts: no forward within a cycle
     - A single-cell packet to ports 0 and 1. Port 1 goes down and its replica is flushed, and the walker's release and egress lane 1's release of the port 0 replica meet in one clock.
     - Both lanes read sum 0 and neither frees the cell, which is lost. The test sends the walker's and egress lane 1's releases of one cell in one cycle and checks the free count.
   * - Release counts: no forward from the write stage
     - As above, but the walker's release waits one cycle behind egress lane 0's release of the same cell on count lane 0.
     - The walker's update misses the first release and the cell is not freed. The test sends both in one cycle and with gaps of one to three cycles.
   * - Release counts: no forward of the colliding write
     - Egress lane 0 releases the cell, and the walker's release is read two cycles later, in the cycle of the first release's write.
     - The update uses an undefined count. The same directed test covers it with a gap of two cycles.
   * - Release counts: freeing lane writes zero
     - Two single-cell packets to both ports. One cell's replicas are returned by egress lane 1 and by the walker in one cycle, and lane 1 frees it.
     - The partial counts keep a sum of one, so the cell's next multicast use would be freed at its first release. The test completes a cell that way, allocates it again from a dry pool and checks that its first release leaves it owned.

A copy that never hands partial chains to the maintenance walker also ends in a deadlock, so lost cells do not pass unnoticed.

Left out of the ownership model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Apart from the release counts the model has no clock. One rule is one message, so it does not check the frees per cycle of DR-2, the free list's latency or the one-in-eight shares of the maintenance walker. While a counted release is in the release-count pipeline only releases and the clock rule fire, which keeps the rest of the block's interleavings out of the pipeline's cycles. A cell freed by the release counts is therefore not allocated again before the pipeline is empty. In the block a freed cell cannot reach the release counts again that soon, because it has to be allocated, enqueued, sent and returned first. Unicast releases and drops skip the pipeline, as they never touch the counts.

The model has one maintenance walker, walker 0 on count lane 0. Walker 1 on count lane 1 is the same case with the lanes swapped, except that lane 1 comes second in a cycle, which the unit testbench covers. The multicast hold is not modelled, so the model shows only that a walker waiting behind egress releases can reach the free list, not how long it waits. Each partial count is kept once, because its copies for the two reading lanes receive the same writes. The model does not size the RAM copies or their macros.

Credits are fixed at one per port, so DR-9 is not checked. Replica ids are not modelled, and admission thresholds appear only as a drop on the first beat. The group's headroom and shared counts are one count, and the queue count is not split into reserved and shared. Breakout modes appear only as ports that are down. Aging is a free choice of the maintenance popper, without timestamps. The never-used counter is a set, so its cells may leave in any order, which includes the counter's own.
