Queue link manager pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Murphi model ``model/queue_link.m`` follows the queue link manager of one dequeue half in the two-lane build, cycle by cycle. One rule firing is one clock cycle, in which each enqueue lane may have an append in its append register and a pop request may arrive. The model holds the design's own state: per sub-queue (one per queue and lane) the packet count, the head and second packets with their node ids and append stamps, and the tail node id, per queue the next append stamp, and per lane the packet link RAM, the register that carries a refill read address to it, its output and the register that carries a link write to it. A packet link read returns the word as it was before the cycle, and a read and a write of the same word in one cycle return undefined data. A reference FIFO per queue records every append in append order (cycle, then lane 0 before lane 1) together with its lane.

Appends and pops come nondeterministically, under the contracts of the queue interface. In each cycle there is no append, one append on either lane, or one on each lane, to any queue, so both lanes can append to the same queue in one cycle. A pop only asks for a queue that holds a packet not yet popped, counting the appends staged in that same cycle, and pops of one queue are at least two cycles apart. An append takes any node that no queue holds and that the other lane does not take in that cycle, so a popped node can come back in the next cycle.

The model makes the same decisions as the RTL. Each append takes its queue's next stamp, lane 0 first, so two appends to one queue in a cycle take consecutive stamps. A pop compares the stamps of the sub-queue heads in the table and takes the older. With no packet of the queue in the table it takes the staged append of the lowest lane. Each sub-queue then behaves exactly as a one-lane queue, with its own refill and link write.

Running it
^^^^^^^^^^

``make model`` checks it with rumur and builds the C output with ``-O2 -mcx16``. We run it at one queue, six nodes, one descriptor value and stamps of four bits, which is one bit more than a node id needs. Six nodes is the smallest size where a sub-queue of four packets meets an append and a pop in one cycle while the other lane appends to the same queue.

.. list-table::
   :header-rows: 1

   * - Queues
     - Nodes
     - Descriptor values
     - States
     - Time
     - Result
   * - 1
     - 6
     - 1
     - 23,184
     - 13 s
     - no error, liveness proven
   * - 2
     - 5
     - 1
     - not finished
     - over 300 s
     - no error until stopped
   * - 1
     - 7
     - 1
     - not finished
     - over 300 s
     - no error until stopped
   * - 1
     - 6
     - 2
     - not finished
     - over 300 s
     - no error until stopped

The larger sizes were run by editing the constants, while other work loaded the machine. Queues and nodes are scalarsets, so states that differ only by their names are counted once.

What is checked
^^^^^^^^^^^^^^^

* Data and order. A pop must hand out exactly the oldest packet of its queue, over both lanes, with its node id and descriptor, and report the lane it was appended on.
* Ownership. After every cycle the head, the second (or the refill on its way from the RAM) and the chain of packet link words of each sub-queue must rebuild exactly the reference packets of that queue and lane, in order, ending at the tail, with stamps rising along the chain. A node is held by a queue exactly while its reference says so, so none is lost or shared.
* Undefined data. The model reads no idle field. Table slots beyond the count, registers that are not valid and the RAM words of free nodes are undefined, and a read of one stops the run. A refill that carries undefined RAM data is an error as well.
* Deadlock. From every reachable state, every sub-queue can still be emptied.

Findings
^^^^^^^^

The one-lane model settled three questions, and each sub-queue keeps those answers: the packets left after a same-cycle pop decide between a direct write and a link write, a pop that meets its own refill takes the RAM word straight into the head, and a pop of an empty table hands out the staged append (unit cases ``model_case_link_collision``, ``model_case_refill_meets_pop`` and ``model_case_empty_queue``, which the two-lane testbench also runs on each lane). The two-lane model asked three more, and a version of the model that decided each one the other way failed as shown below. In the traces, "append" is the cycle in which the append sits in the append register.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Variant
     - Counterexample
     - Decision and test
   * - Stamps only as wide as a node id (three bits for six nodes)
     - Lane 1 appends A, lane 0 appends B, C and D, lane 0 appends E while a pop takes A, and lane 1 appends F. The next pop compares B (stamp 1) with F (stamp 5), which lie half the stamp range apart, and takes F.
     - Stamps are one bit wider than a node id, so two heads of one queue are always less than half the range apart. Unit cases ``model_case_stamp_alias`` and the stamp wrap run.
   * - Both appends of a cycle take the same stamp, and equal stamps go to lane 1
     - Two appends to an empty queue in one cycle, then a pop, which hands out lane 1's packet.
     - Two appends to one queue in a cycle take consecutive stamps, lane 0 first. Unit case ``model_case_equal_stamps``.
   * - The link write of an append counts any pop of its queue
     - Lane 1 appends A, lane 0 appends B and C, then lane 0 appends D while a pop takes A. Lane 0's sub-queue still holds two packets, but its append counts one as popped and puts D into the second slot instead of linking it behind C.
     - Only a pop of the same sub-queue counts, so the merge's lane pick goes into every pop condition of a sub-queue. Unit case ``model_case_lane_write``.

What else had to be decided:

* The merge reads only flops. A staged append is younger than every packet of its queue in the table, because its stamp was taken after theirs, so the stamp compare needs only the two table heads, and the staged appends decide only when the table holds none of the queue. The RTL forms the older lane of every queue from its head flops in parallel, and a pop only selects it.
* Stamps are taken one cycle before the append register, from a counter per queue. Lane 1 adds one when lane 0 appends to the same queue in that cycle.
* The lane is not stored in the packet link word. The sub-queue that a packet is popped from gives it.
* Each lane's packet link RAM takes the link writes of that lane only, and the refill reads of the half's one pop per cycle, so it never sees two reads or two writes in one cycle. The model shows that, as in the one-lane build, no read and write of one word meet.

What the model leaves out
^^^^^^^^^^^^^^^^^^^^^^^^^

* A second queue. All the new requests meet within one queue, and a node that leaves one queue and is appended to another in the next cycle behaves as a node reused in the same queue. Two queues at five nodes did not finish within five minutes.
* The cell link RAMs, their forwarding and the halves a cell link write goes to, which the unit testbench covers.
* Descriptor contents, which are one value here. A descriptor travels in the same word as its node id, and the unit testbench checks every descriptor.
* Queues of more than six packets, the pop tier, ``empty``, ``queues_empty``, the aging heads and the packet statistics.
* Reset in mid-operation.
* The input contracts are assumed, not checked. The RTL checker asserts them in every simulation.
