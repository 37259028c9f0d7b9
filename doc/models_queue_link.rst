Queue link manager pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Murphi model ``model/queue_link.m`` follows the queue link manager cycle by cycle. One rule firing is one clock cycle, in which an append may sit in the append register and a pop request may arrive. The model holds the design's own state: the queue table (per queue the packet count, the head and second packets with their node ids, and the tail node id), the packet link RAM, the register that carries a refill read address to the RAM, the RAM output, and the register that carries a link write to the RAM. A packet link read returns the word as it was before the cycle, and a read and a write of the same word in one cycle return undefined data. A reference FIFO per queue records what was appended, in order.

Appends and pops come nondeterministically, under the contracts of the queue interface. A pop only asks for a queue that holds a packet not yet popped, counting the append reported in that same cycle, and pops of one queue are at least two cycles apart. An append takes any node that no queue holds, so a popped node can come back in the next cycle, sooner than a real cell can return through the egress side.

Running it
^^^^^^^^^^

We run it at two queues, five nodes and two descriptor values, which is the smallest size where a queue of four packets meets an append and a pop in one cycle::

    rumur model/queue_link.m --output build/queue_link.c
    cc -O2 -mcx16 -o build/queue_link build/queue_link.c -lpthread
    ./build/queue_link

.. list-table::
   :header-rows: 1

   * - Queues
     - Nodes
     - States
     - Time
     - Result
   * - 2
     - 5
     - 2,081
     - under 1 s
     - no error, liveness proven
   * - 3
     - 6
     - 14,288
     - 9 s
     - no error, liveness proven
   * - 2
     - 7
     - 13,541
     - 21 s
     - no error, liveness proven

The larger sizes were run by editing the two constants. Queues and nodes are scalarsets, so states that differ only by their names are counted once.

What is checked
^^^^^^^^^^^^^^^

* Data and order. A pop must hand out exactly the oldest packet of its queue, node id and descriptor.
* Ownership. After every cycle the head, the second (or the refill on its way from the RAM) and the chain of packet link words from there must rebuild each queue exactly as its reference FIFO holds it, ending at the tail. A node is held by a queue exactly while its reference says so, so none is lost or shared.
* Undefined data. The model reads no idle field. Table slots beyond the count, registers that are not valid and the RAM words of free nodes are undefined, and a read of one stops the run. A refill that carries undefined RAM data is an error as well.
* Deadlock. From every reachable state, all queues can still be emptied.

Findings
^^^^^^^^

The plan gives two bypasses: appends to a queue with fewer than two packets go straight into the flops, and a pop hands out the head while the RAM fetches the next packet. Three questions were left open, and a version of the model that decided each one the other way failed as shown below. In the traces, "append" is the cycle in which the append sits in the append register, one cycle after it was offered on the link interface.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Variant
     - Counterexample
     - Decision and test
   * - Direct writes decided on the packet count before the same-cycle pop
     - Two appends to q, then an append to q and a pop of q in one cycle. The append writes the link word of the new head while the refill reads the same word, so the refill is undefined.
     - The packets left after the same-cycle pop decide. With two left or more the link is written, otherwise the append goes straight into the head or second slot. Directed case ``model_case_link_collision``.
   * - The refill lands only in the second slot
     - Four appends to q (one to the other queue in between), a pop of q, an idle cycle, a pop of q. The second pop comes in the cycle the refill arrives and finds the second slot empty.
     - The RAM word goes straight to the head, and its node id straight to the next refill address, when a pop meets its own refill. Directed case ``model_case_refill_meets_pop``.
   * - A pop sees only the queue table
     - An append to an empty queue and a pop of that queue in the same cycle. The pop is allowed, because the append is reported in that cycle, but the table is still empty.
     - A pop of a queue whose table is empty hands out the staged append. Directed case ``model_case_empty_queue``.

With these three decisions the packet link RAM never sees a read and a write of the same word in one cycle, so it needs no bypass of its own. The RTL checker asserts this (``a_packet_link_ports``).

What else had to be decided:

* The append register is the append report. ``app_valid`` rises in the cycle the append updates the table, so the earliest pop of a packet meets it there.
* A pop selects the second node of its queue and registers it, and the RAM is read in the next cycle. Selection and RAM address are in separate stages, so the refill lands two cycles after the pop, which is exactly the earliest next pop of that queue.
* The link write of an append is registered too, one cycle after the tail is selected. The model shows that the read of a link word always comes later than its write.

What the model leaves out
^^^^^^^^^^^^^^^^^^^^^^^^^

* The cell link RAM and its forwarding, which the unit testbench covers.
* Descriptor contents beyond one bit, queues of more than seven packets, the pop tier, ``empty``, ``queues_empty`` and the packet statistics.
* Reset in mid-operation.
* The input contracts are assumed, not checked. The RTL checker asserts them in every simulation.
