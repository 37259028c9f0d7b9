Cell ownership
~~~~~~~~~~~~~~

``model/ownership.m`` is a Murphi model of how a cell pointer passes between the cell pool, the ingress side, the enqueue path, the queues, the dequeue engine, the egress side and back. Each rule is one message, and the receiver checks the message against what it holds. A release of a cell that is already free, a tag that does not match the cell, a pop that reaches an empty queue or a partial chain with nowhere to go is an error, not a case to ignore. ``make model`` generates the checker with rumur, compiles it with ``-O2 -mcx16`` and runs it in ``build/model``.

Besides the block's own state, the model keeps a ghost count of the owners every cell should have: one from allocation, R while it belongs to a multicast packet of R replicas, and zero once free. Multicast is modelled as planned, with a side FIFO for the replicas after the first. Cells and ports are scalarsets, so rumur folds states that differ only by a renaming.

Size and result
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Item
     - Modelled
   * - Cells
     - 3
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

The run finds no error in 1,078,863 states, with 6,966,695 rules fired, in 77 s of search on the shared build machine. With four cells the search had covered 3.67 million states without an error when it hit the five-minute limit, so the model stays at three.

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
   * - Reset
     - every pointer outside the block becomes void
     - nothing returned before ``init_done`` is used

The invariants are that every cell is in exactly one place, or, for a multicast cell, that its references plus its release count equal R. Every chain is linked, each queue count equals the cells of its packets, and the group's reserved and other counts equal the charged cells. Liveness requires that every cell can reach the free list again from any state. Rumur's default deadlock check also runs.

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

A copy that never hands partial chains to the maintenance walker also ends in a deadlock, so lost cells do not pass unnoticed.

Left out of the ownership model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The model has no clock. One rule is one message, so it does not check the two frees per cycle of DR-2, RAM latency and forwarding, the release-count read-modify-write of one cell in back-to-back cycles, or the one-in-eight shares of the maintenance walker.

Credits are fixed at one per port, so DR-9 is not checked. Replica ids are not modelled, and admission thresholds appear only as a drop on the first beat. The group's headroom and shared counts are one count, and the queue count is not split into reserved and shared. Breakout modes appear only as ports that are down. Aging is a free choice of the maintenance popper, without timestamps. The never-used counter is a set, so its cells may leave in any order, which includes the counter's own.
