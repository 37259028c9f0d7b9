Known issues
============

Each entry gives one line and its reason. An entry that starts with a test name in literal quotes marks a test that is known to fail, and ``make test`` reports it apart from the other failures.

Failing tests
-------------

None at present.

Features not built yet
----------------------

- PFC generator: the ``pfc_*`` outputs stay zero, so no lossless guarantee holds yet (DR-10, DR-13, SR-1).
- Multicast replicator and replica ids: packets with more than one mask bit are dropped and counted (SR-3, SR-4).
- Admission thresholds (queue minimums, dynamic shared limits, headroom) and ECN marking: every check passes, every cell is charged as shared and ``enq_ect`` is not looked at (SR-6).
- Strict-priority and guaranteed-rate tiers and the shapers of the scheduler (DR-11 is built only for the DWRR tier).
- Head-of-queue aging (DR-3), per-queue enqueue, drop and mark counters and watermarks (DR-5), shadow threshold registers with commit, and the pause-storm watchdog.

Checks not in CI yet
--------------------

- Coverage is measured by ``make coverage`` and reported, not gated. The 90% line and branch gate is not applied.
- No SymbiYosys proofs and no mutant table exist yet.
- ``make pnr`` (layout of the reduced build) and the equivalence check of its netlist are not built yet.

Weaknesses
----------

- The top-level model sees pops only through the per-queue packet counts read at quiet points, because pops are not visible at the ports. Once thresholds make the order of charges and pops matter, it needs a tolerance or pop events.
- The same-queue test cannot prove at the ports that the enqueue and the pop met in one cycle. It sweeps the last beat over a window around the credit return, which covers the collision by the stated latencies.
- The DWRR shares are checked as plus or minus 2 points over 30,000 to 60,000 cycles in the unit test, not per 50-round window. The top-level case of the second review runs about 5 rounds at the minimum quantum, not 50: fifty rounds are about 1.4 million cycles, some 15 minutes of simulation.
- Admission decisions in the cycles right after a ``PORT_ENABLE`` write are not tested.
- With lengths charged on return, a queue can overrun its deficit by up to two packets in 2x100G.
- The maintenance walker frees a multi-cell item at one cell every two cycles, because it reads each cell's link before freeing it.
- A counted internal release (a flushed multicast cell) waits while counted egress releases use the release-count pipeline every cycle. Multicast is not built, so no such release exists yet.
- ``egr_cell``, ``egr_len``, ``egr_tc``, ``egr_ce``, ``egr_tag`` and the maintenance release data are unknown while their valid is low, until the first descriptor has been loaded. The valids, ``egr_sop`` and ``egr_eop`` are known from reset.
- A statistics read returns its data through a small multiplexer from the owning unit's registers rather than from a register of the CSR block.
- The queue link manager's refill path goes from the packet link RAM output into all 64 queue table entries in one stage. It meets the clock in a trial synthesis of the unit, which is not the layout.
- ``port.queues_empty`` will not see packets held in the future replicator.
- One planted fault in the queue link manager (deciding a link write on the count before a same-cycle pop) only adds a write to a word that is never read again, so no test can catch it. It is equivalent and would need a waiver if drawn as a mutant.
- The ownership model has no clock, so DR-2, RAM latency, forwarding and the one-in-eight shares are checked only by simulation. Credits are fixed at one per port in it, so DR-9 is not model-checked.
