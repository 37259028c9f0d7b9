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
     - Picks in flight in 2x100G (a queue with k packets picked exactly k times, maintenance pops counted), the committed-cell limit per mode, paused classes and down ports never picked, maintenance spacing, DWRR shares against an independent fair-share model (128:64, 3:1 with mixed lengths, 1:2:4:8, and the second review's capped 75% case), one pop per cycle in every mode.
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
     - Queue flush in mid-traffic, flush done, no leaked cell, and a line-rate queue of the same port keeping its rate (DR-4).
   * - ``test_port_down``
     - Port disabled in mid-traffic and while a packet is half sent, drained status, re-enable and mode change refused before drained (DR-7), credits back at depth (DR-9).
   * - ``test_pause``
     - After ``rx_pause`` rises, a class stops within the committed-cell rule of the interface, in each mode, with small, mixed and jumbo frames, and every frame that leaves during short pause windows was picked with fewer cells committed than the limit (DR-12).
   * - ``test_interface_rules``
     - Allocation stability under backpressure and the four-cycle reuse of a released address, a credit and an emission in one cycle, credit depth and DWRR weights written during traffic, ``enq_ready`` while most beats are dropped, ``init_done`` timing, back-to-back APB transfers and ``irq``.
   * - ``test_review_cases``
     - The second review's failed-packet reversal with concurrent departures (SR-2) and the DWRR shares with emptying queues (SR-5).

The cases of the cell ownership model that the built design can show are tests of their own in ``test_ownership_cases``: a second failure while the walker is busy with a partial chain (``enq_ready`` holds the beat), and cells returned the cycle after they leave with only a few cells in circulation, which needs every link read before the cell is freed. The pipeline model's three counterexamples are directed cases of ``unit.queue_link``.

Planned tests for parts not built yet
-------------------------------------

These cases come from the reviews and the requirements' corner cases. Each becomes a test when its unit is built.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Test to add
   * - SR-1
     - An empty lossless group with a shared limit below the hysteresis gets XON after draining, with alpha 1/128 and with alpha 1/4 under bulk load.
   * - SR-2, headroom form
     - A lossless group at its shared limit takes a 36-cell packet into headroom, 20 older cells are released during its beats, and it fails at its last beat: headroom ends at 0 and shared 20 lower.
   * - SR-3
     - Lossless multicast to eight paused ports up to the replica-id limit: XOFF is sent before ids run out and no lossless packet is dropped.
   * - SR-4
     - Lossy broadcast at 37.2 Mpps to seven ports with 260 Mpps of lossless unicast: no lossless packet is lost and ``enq_ready`` does not stall the unicast sources.
   * - SR-6
     - A lossy group with alpha 8 and 5 shared cells free offered a 36-cell frame: the frame is dropped, and a long-cable XOFF still finds all programmed headroom.
   * - DR-3
     - In 2x100G, aging a queue whose head was just picked never removes the packet behind it.
   * - DR-5
     - A multicast packet to eight ports with one replica admitted updates eight counters in one cycle, with an APB read of them in the same burst.
   * - DR-10, DR-13
     - 7:1 incast into one lossless class with no drop for every cable delay from 1 m to 10 km whose headroom is programmed, with jumbo and small frames.
   * - Ownership model cases
     - Aging of a queue with a pick in flight, the tag of a multicast packet's partial chain, a replica appended to a port that is down, and a port taken down mid-packet with reserved cells (the hand-over must carry the cell's index so ``resv`` stays right).
   * - Requirements' corner cases
     - Thresholds rewritten while a group sits above its new XOFF level, pointer exhaustion while headroom is in use, alpha changed with the shared pool full, a multicast packet whose last port goes down mid-replication, a pause storm on one class alongside line-rate lossy traffic.
