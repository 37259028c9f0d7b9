Known issues
============

Each entry gives one line and its reason. An entry of the Failing tests section that starts with a test name in literal quotes marks a test that is known to fail, and ``make test`` reports it apart from the other failures. Every known failing test belongs to the two-lane build.

Failing tests
-------------

None at present.

Checks not in CI yet
--------------------

- ``make pnr``, ``make eqcheck``, ``make gls`` and ``make gls-reset`` passed on the current RTL at commit 5d0e199 (no router violation, no negative setup or hold slack, worst or total, at either corner, slow corner setup +158.8 ps, fast corner hold +17.1 ps), and ``make pnr`` passed in two earlier runs with the same settings, on the RTL of release 1.0 and before it. ``make pnr-two_lane`` passed on the reduced two-lane build at the same commit with the same checks (231 macros, slow corner setup +157.9 ps, fast corner hold +10.1 ps), and ``make eqcheck-two_lane``, ``make gls-two_lane`` (``test_tl_throughput``, both modes) and ``make gls-reset-two_lane`` passed on its routed netlist. The two-lane layout's other top-level tests have not been run at gate level. No other placement seed has been tried for either build. The router needed the pin-edge settings of the layout notes (Layout of the reduced build, Pin edge of the macros) to close, so a change of macro count, channel width or core size should be taken through a full run before it is trusted. A routed netlist proves equal only to RTL that behaves alike at the ports, so after any later change of the RTL ``make eqcheck-ref`` and ``make eqcheck`` (or their ``-two_lane`` forms) must be run again, and a new layout made if they fail.
- The equivalence proof of the routed netlist (``make eqcheck``, about 5 minutes) takes the reference's unknown values (a RAM read meeting a write of the same entry) as don't-care and compares the 68 macros at their pins only, because the macros have no logic view. It lets the reference start in whatever state matches, so the start state is left to the reset check of ``make gls-reset``.
- The gate-level top-level test (``make gls``) runs the netlist in two-state simulation from a random start state, because four-state simulation with cocotb runs about one cycle a second on 400,000 cells. The four-state check from unknown values is the reset testbench of ``make gls-reset``.
- The fast corner's extra unconditional XOR and XNOR arcs are skipped by the timer. The conditional arcs of those cells are still timed for hold.
- The top-level tests run on the full build in CI. A run on the reduced build needs ``FULL_F=rtl/ltm_reduced.f`` and writes the same log and results file as the full-build run. ``test_random_traffic`` holds its packets back at the partition limit so it also passes on the reduced build, where it filled the pool before.
- The equivalence proofs of mutants M26, M29, M37, M40, M41, M45 and M56 take about 24, 14, 5, 4, 4, 1 and 6 minutes, so ``make mutant-proofs`` runs them outside CI, and CI reports the seven rows as skipped. On the current RTL M29, M37 and M56 were proved equivalent, M40, M41 and M45 were proved again after the last admission change, and the proof of M26 ran past the run's 15-minute limit on a loaded machine, so M26 was last proved on the RTL of release 1.0. The proof of M45 compares the decision stage through a view that passes the append queue only with its valid, as every consumer reads it, and holds for inputs in which a passing queue check implies that one replica fits the egress pool. ``formal.adm.fits`` (``make formal``) proves that of the second stage from the third cycle after reset, with every input of admission free, and no beat is valid before it.
- The equivalence proofs of mutants M67 and M78 take about 10 and 1 minutes and run with ``make mutant-proofs`` outside CI, which reports the two rows as skipped. Each was proved on the current RTL. M67 changes the one-lane arm of a ``LANES > 1`` branch of the queue link manager, which the two-lane build, on which its row runs, does not use. M78 widens a spill slot's index by a bit that is zero in every write. M60 and M66 changed lane 0's charge under its one-lane alias in admission and were proved equivalent, then left the table when those aliases were removed from the RTL.
- Mutants M20 and M31 survive their unit tests and are waived, the two waivers the mutant rules allow, each with its reason in ``dv/mutants/<id>.waiver``. Neither can be seen from outside the block: M20 changes the reset value of a storm flag that the counters never use while every port is down after reset, and M31 leaves the token buckets empty until the first commit, which every shaped rate needs and which fills them. A proof of M20 at depth 5 did not finish in 15 minutes, and M31 is not equivalent at the scheduler's own boundary, where the live rates are free inputs. CI reports the two rows as skipped.
- CI runs every top-level module once, under Verilator with coverage and every bound assertion, and only the reset modules again on the simulator. The simulator's runs of every top-level module of both builds (``make top-tests``, ``make top-tl``) and the unit testbenches on the reduced build run outside CI with ``make test-extra``. They were not rerun in full on the final tree: the one-lane modules last ran in full on the simulator in the previous round's CI and passed, and each two-lane module and each changed one-lane module ran on the simulator when it was written or changed. ``.ci/run`` on a clean clone with an empty HOME took 19.4 minutes on 8 cores of an otherwise idle machine and ended 312 passed, 0 failed, 18 skipped. An earlier run of nearly the same checks took 38 minutes on a machine shared with other work. The long modules and mutant rows are listed first, and each module runs once. The run's CPU time was not measured. It is at most 155 CPU-minutes (8 cores for 19.4 minutes), so a machine with two cores needs at least 78 minutes and may pass CI's limit of 120 minutes, in which case more of the one-lane checks must move out of CI or be shortened.
- The weights 128 and 64 case over 50 rounds runs only with ``LTM_LONG=1 make top-test_sched_share`` (about 19 minutes of simulation), not in CI. CI reports it as skipped.

- Only the reduced two-lane build has been laid out (``make pnr-two_lane``). The two-lane proofs cover the cell pool, the replicator's id list, the queue order of one half and the path of a cell (``formal.pool.conservation_two``, ``formal.repl.ids_two``, ``formal.queue.ordering_two``, ``formal.path.round_trip_two``) and admission's lane-1 rule and lockstep (``formal.adm_pair``), and all but the id list and ``formal.adm_pair.ready`` are bounded. The multicast hold with two walkers has no proof. Its proofs (``formal.maint.wait``, ``formal.hold.emission``) take the one-lane build, and with two walkers only the bound checker ``ltm_maint_wait_check`` and ``test_tl_hold`` check it.
- The two-lane gate of ``make coverage`` (``coverage-tl``) measured 98.2% of the lines and 96.4% of the branches of the RTL that the two-lane build elaborates, with no exclusion, and 225 of 225 cover points hit over the 19 two-lane modules, lane 1's 44 admission points among them. Lane 0's ``c_reversal_meets_departure`` rests on one case (``test_tl_cover_rest.lossless_failures_among_departures``), in which the release lanes are drawn at random.
- The two-lane Verilator model builds in about 3 minutes in CI on an idle machine, and its 19 modules take 24 s to 3.7 minutes each, the longest ``test_tl_cover_rest`` (220 s), ``test_tl_corners`` (185 s) and ``test_tl_incast`` (166 s). The model makes only the top's ports public and compiles at ``-O1``, as the one-lane model now does.
- In CI the two-lane unit cases run on the simulator and the two-lane top-level modules under Verilator, both on the full two-lane build. ``make check-tl-extra`` runs them on the reduced two-lane build, outside CI, with its results in ``build/results-tl-extra``. It leaves out ``test_tl_incast``, whose 1 km case needs 2,520 cells of headroom where the reduced build has 1,454, and ``test_tl_ecn``, which holds 1,240 packets in a paused queue, more than the reduced build's reset ingress pool of 1,102. On the current RTL it gave 40 passed and 0 failed (nine unit testbenches and 31 top-level cases in ten modules). ``test_tl_admission_rows``, ``test_tl_pfc``, ``test_tl_replicas``, ``test_tl_shapers``, ``test_tl_stream_errors``, ``test_tl_cover_rest`` and the depth-64 case of ``test_tl_hold`` have not been run on the reduced two-lane build yet.
- ``test_tl_incast`` runs 1 m, 100 m, 1 km and the longest cable that fits (8 km) in CI. Every kilometre from 1 km to 8 km runs with ``LTM_LONG=1 make top-tl-test_tl_incast`` (about 8 minutes of simulation), and CI reports that case as skipped. Both passed on the current RTL.
- The mutant rows M02, M03, M05 to M10 left the table because the two-lane work rewrote their lines, and eight rows drawn from the current RTL by the table's rules took their place (M48 to M52 and M54 to M56, where M56 replaced M53, which did not build). None of those drawn lines is code of the two-lane build only. Rows M57 to M78 were drawn from the two-lane work and run two-lane cases on the two-lane build (see the test plan, Mutants).

Weaknesses
----------

- Two-lane build: ``formal.repl.ids_two`` runs with 16 ids, so ``available`` reaches 16 but the open count never exceeds it, and the clamp of a larger open count to 16 is checked in simulation only (``a_available_exact``).
- Two-lane build: the full two-lane build meets 384 MHz in synthesis with 135.7 ps and its layout estimate with 98.0 ps (``SYNTH_THREADS=2 make synth-two_lane``, 671,951 cells), on a group headroom count of admission into its second stage. An earlier RTL gave 103.4 ps and 29.3 ps (671,153 cells) on the second stage into the egress pool count, so the estimate of one path moves by tens of picoseconds with changes elsewhere. The layout of the two-lane build has not been run.
- Two-lane build: the egress pool count takes pops off one cycle late and its check leaves out the cycle's own departures, so ``EGRESS_USED`` reads high by one cycle of pops and a lossy packet near the end of the egress pool can be refused where an exact count would take it.
- Two-lane build: of two failed packets of one cycle bound for the same half's walker, lane 1's waits in its hand-off behind lane 0's, and admission stalls only when that hand-off is already full. ``test_tl_failures`` saw ``enq_ready`` low in about half the cycles of bursts of 35-cell failures on both lanes to one half, which only logs it.
- Two-lane build: a released address is offered again from t + 5, one cycle later than in the one-lane build.
- Two-lane build: the ownership model runs at 2 cells with one maintenance walker, no multicast hold, and the rest of the block paused while a counted release is in the pipeline; the queue link model runs at 1 queue and 6 nodes with one descriptor value. Larger sizes did not finish within five minutes.
- Two-lane build: while admission stalls, a first beat can wait in its lane's input skid, and its ECN ramp count o is then that of a cycle between t + 1 and D - 2, which the admission testbench accepts as a window rather than one cycle.
- Two-lane build: the lane-1 rule proofs (``formal.adm_pair``) are bounded at 7 cycles, so they cover only the first row of decisions after reset, from empty counts, and k-induction fails in its step on states that reset does not reach. The proof of the replicas' queue limits (``formal.adm_pair.replicas``) is not in ``make formal`` and has no result, because its first row was not decided in 14 minutes. The same assertions check every decision in every two-lane test. The order checks follow at most 8 beats per lane. ``ltm_cell_link_check`` runs only at the top of the two-lane build, because the queue link unit testbench reads a half's own stale copy on purpose.
- Two-lane build: ``formal.queue.ordering_two`` is a BMC of 8 cycles on half 0 and ``formal.path.round_trip_two`` one of 26 cycles, one short of a cell that follows a packet of the other lane back to the free list. k-induction without invariants of the sub-queues fails from unreachable states within seconds, and no such invariants were written for two lanes, since the one-lane set did not close either. From reset a queue's append stamps go round only after about 80 cycles at the proof size, so ``formal.queue.ordering_two`` does not reach a pop across the wrap. ``formal.queue.ordering_wrap`` starts the stamps from a free value and reaches it, but also only within 8 cycles. In simulation only the queue link unit testbench drives a queue round its stamps. ``make unit-tl-queue_link`` runs one wrap, so its 255 pops across the wrap all take lane 0, and only ``make unit-tl-reduced-queue_link`` (four wraps) pops lane 1 across the wrap.
- Two-lane build: in ``test_tl_throughput`` the order checker ``ltm_queue_order_two_check`` counts no two appends to one queue in one cycle, and in ``test_tl_maintenance`` 17 of them but none that meets the pop of a one-packet queue. The other two-lane modules were not counted. The queue link unit testbench reaches both cases (17,050 and 16,161 times in ``make unit-tl-queue_link``).
- Two-lane build: ``test_tl_hold`` raises the hold by flushes only. At the reset credit depth of 16 each hold ends with its own burst of returns (the longest seen was 34 cycles, well below M + 8). The depth-64 case reaches M + 2 (holds of about 254 cycles with M about 253), on the walker of half 1 with bursts on lane 1 only.

- The top-level model takes a release off the ingress view at once, while a decision sees it five cycles later (interface, Admission thresholds), so a lossy decision within about two cells of the ingress pool's edge can differ from the block. The random traffic test stays a jumbo packet away from the edge.
- The top-level model takes a decision's ECN ramp count o with every decision before it, where the interface leaves out those of the two cycles before and, in the two-lane build, lane 0's packet of the same cycle for lane 1. A top-level check of a mark or drop on a ramp that changes over the last few packets of a queue must allow for it.
- The top-level model gives back the replica ids of a packet that fails at the next packet's first beat (sop inside) before that packet's decision, where the interface gives them back only after it. At a replica id limit the model can then admit a packet that the block drops.
- The reset ``INGRESS_POOL`` keeps the buffer partition only for an ingress side that holds at most 32 addresses. One that holds more must lower the pool before it sends traffic.
- The synthesized full build meets 384 MHz with 88.3 ps, and the layout estimate of the same run leaves 19.2 ps (0.7% of the period), on a path within admission's second stage (``make synth``, 455,263 cells, current RTL). Release 1.0 gave 197 ps and 83 ps. The RTL has since gained the two-lane build's generate blocks, and which change took the margin has not been examined. Synthesis repeats exactly for the same RTL, but the estimate of one path moves a lot with changes elsewhere. The unicast free check into the second stage came out between 18 and 90 ps over four runs whose RTL differed only in the replica id counts, so none of the second stage's paths has a wide margin for layout. An admission path within about 30 ps of the period in the estimate is to be restructured in the RTL, and this one (the second stage's register back into itself through its hold and decision logic) has not been yet, because that change needs the one-lane layout and its equivalence proof made again.
- The 48-bit counter wrap and a latched high half that is not zero are tested only in the register block's unit testbench, which presets a counter row through the RAM model.
- While ``WD_TIMEOUT`` is 0 a watchdog timer holds its count, so raising the timeout from 0 under a long pause fires a storm after the new timeout, measured from the commit.
- The free count that sets a dynamic limit still counts as used the shared cells of the pops, reversals and releases that the interface document names for each decision cycle (Admission thresholds), so a limit can be lower than exact by the alpha-scaled number of those cells. It can only drop a packet that an exact limit would admit.
- At the top level the unicast ECN ramp (``test_ecn``) is checked only statistically. The LFSR lanes are checked draw by draw in the admission testbench and through the replicas of ``test_multicast_admission``.
- Under load the threshold tests resolve decisions within 360 cells of a ramp edge or the headroom limit at the ports instead of predicting them, so those runs check consistency rather than each decision. The directed cases hold egress and check every decision.
- The incast link partner delivers each frame's beats back to back instead of spread at line rate, and ``test_incast`` runs jumbo frames only. Small frames need far more headroom per group (see the specification's table).
- The 512-cycle aging bound holds for one aged queue of a port at a time. A port takes one maintenance pop in eight of its slots, so in 8x25G eight aged classes of one port leave 64 cycles apart.
- A 16-bit timestamp means a head that waited more than 32,768 ticks while its class had aging off looks young once aging is turned on. When ``AGE_TICK`` changes at a commit, packets already queued are judged in ticks of mixed length.
- Under a slow port shaper, a DWRR queue that was not yet backlogged when its port stepped to a new sub-round waits for the next round. At a port rate of 200 Mb/s one queue got nothing for 300,000 cycles in the unit test.
- A guaranteed queue can overrun its credit by about three picks, which is carried as overdraft into the next period.
- Short-term shaper accuracy: buckets are refilled round robin, so a bucket trails an ideal one by up to one refill (2,083 bytes for a 100 Gb/s queue), and a shaped queue can go negative by about three small packets before its charges land. The long-run rate is exact.
- Lossless multicast of small frames is covered only as far as the 8,192 replica ids reach: eight groups at 1 m, three to six at 100 m, one 25G or 50G group at 1 km and none at 10 km (the specification's id headroom table). It is a capacity limit of the id pool like DR-13 for cells.
- The replica FIFO has no overflow guard of its own. It relies on admission's id rules, under which it cannot fill, and an assertion checks it in simulation.
- A replica id given back by a pop can reach the id counts up to three cycles late, so a decision near an id limit can send a packet to id headroom, or drop it, where an exact count would not. The interface document states it.
- With traffic flowing, the top-level model cannot see a pop before the replica starts to leave, so id decisions near a limit are settled from the ports: about 400 of 550 decisions of ``test_multicast_ids.ids_near_limits_under_traffic`` were left open, and that run checks consistency rather than each decision. The directed cases with paused ports check every decision. Where the model leaves a group's split between shared ids and id headroom open, the next quiet point checks only the group's total and then takes the split it reads.
- ``test_counters``, ``test_multicast_ids`` and ``test_multicast_fifo`` take about 1.5 to 2 minutes each on the simulator, over the minute aimed at for a test module, mostly in the 16,384-cycle start-up sweep of each case.
- Watchdog removals are counted as maintenance pops whose queue was in a storm two cycles earlier, the scheduler's gap between drain sample and pop. The checker uses the same rule, so it would not see a change of that gap.
- About 26,000 flops hold the shadow and live register sets, a large share of the block's area.
- The top-level model sees pops only through the per-queue packet counts read at quiet points, because pops are not visible at the ports.
- The same-queue test cannot prove at the ports that the enqueue and the pop met in one cycle. It sweeps the last beat over a window around the credit return, which covers the collision by the stated latencies.
- The DWRR shares are checked in CI over 50 round periods with weights up to 2; the weights 128 and 64 case over 50 rounds runs outside CI (see above).
- With lengths charged on return, a queue can overrun its deficit by up to two packets in 2x100G.
- The maintenance walker frees a multi-cell item at one cell every two cycles, because it reads each cell's link before freeing it.
- ``egr_cell``, ``egr_len``, ``egr_tc``, ``egr_ce``, ``egr_tag`` and the maintenance release data are unknown while their valid is low, until the first descriptor has been loaded. The valids, ``egr_sop`` and ``egr_eop`` are known from reset.
- A statistics read returns its data through a small multiplexer from the owning unit's registers rather than from a register of the CSR block, and ``prdata`` is an OR of three registered words after flops.
- The queue link manager's refill path goes from the packet link RAM output into all 64 queue table entries in one stage. It meets the clock in synthesis, which is not the layout.
- One planted fault in the queue link manager (deciding a link write on the count before a same-cycle pop) only adds a write to a word that is never read again, so no test can catch it.
- The ownership model has no clock, so DR-2, RAM latency, forwarding and the one-in-eight shares are checked only by simulation. Credits are fixed at one per port in it, so DR-9 is not model-checked.
- Formal proofs of ordering and the dequeue engine are bounded at 6 to 8 and 9 to 16 cycles (solver time rises steeply past them). Occupancy, the pool's progress and share proofs, the walker's wait, the hold proof, the three replicator proofs and admission's proof are unbounded.
- ``formal.pool.conservation`` is a BMC of 25 cycles, because an induction over the invariants that the harness asserts for every cell was not decided (k = 1, 2 and 4 with yices, bitwuzla and boolector after 5 to 8 minutes, k = 1 with yices after 40 minutes, ABC ``pdr`` after 15 minutes with 34 properties proved). The free-list place invariants are the part the solvers do not close.
- ``formal.path.round_trip``, the proof that follows a cell from allocation through a queue and back to the free list, is a BMC of 30 cycles, the first depth at which the second cell of a packet queued behind another packet is back in the free list. An induction at k = 10 fails from unreachable states, as the harness asserts no invariants of the queue link manager and the dequeue engine, and ABC ``pdr`` proved none of its properties in 10 minutes. The harness also keeps to port 0, unicast packets of one or two cells, and a slot with credit in every cycle.
- ``formal.pool.conservation_two``, the cell pool of the two-lane build, is a BMC of 24 cycles with ABC's ``bmc3`` (1 min 19 s, or 3 min 19 s beside another proof, ``make formal-pool.conservation_two``), which leaves 7 cycles of traffic after the sweep. Each further cycle takes about 2.4 times the one before, so 25 cycles would pass the 5 minutes aimed at for one proof. Its k-induction over the invariants of all 16 cells (task ``conservation_two_induct``) was not decided in 15 minutes at k = 2 with yices, nor in 10 minutes at k = 1 with bitwuzla after the count-pipeline lemmas were added.
- The pool harness's invariants of every cell and the path harness's properties have no concurrent SVA checker in simulation, only the unit checkers that cover their parts.
- ``formal.queue.ordering`` and ``formal.queue.state`` are bounded at 8 and 6 cycles, because the induction step over the shadow FIFO invariants had not returned after 10 minutes with any solver tried. The state checks cost minutes per cycle from cycle 5.
- The shadow FIFO properties of the queue harness (every pop returns its queue's head, and the state checks of ``formal.queue.state``) have no concurrent SVA counterpart in simulation yet. ``ltm_queue_order_check`` carries only the two watched packets.
- The dequeue proofs are bounded (conservation at 9 cycles, progress at 16, chain order at 10), because their harness has no shadow of the port walkers and the cell chains to make an induction step hold. Progress by k-induction at k = 16 fails in the step. A later cell that follows another packet of its queue out of the port is reached only in ``formal.deq.order``, with unicast packets of at most two cells, ports that stay up and no maintenance work.
- The replicator proofs end at the id return, which stands for the replica's release. The releases of its cells and the freeing of the cell are proved only piecewise, by the dequeue and pool proofs.
- The replicator proofs rest on lemmas that read the internal state of the replicator and its id list by name (stage, side RAM, prefetch FIFO), so a change to either unit's structure needs the lemmas changed with it before the proofs close again.
- At 8 replica ids the id list never uses its spill buffer or RAM, so the replicator proofs do not cover that path (the pool proof does, at 16 cells).
- Planted faults F12 and F14 fail on the replicator proofs' lemmas (the replicas owed by the side FIFO, the stored mask) within 4 and 3 cycles, before the end properties they were written for are reached.
- Multicast egress free checks use the egress free count one cycle of departures behind the exact count, so near the limit a packet can keep fewer replicas than an exact count would.
- While admission stalls, the ECN ramp's count stays at its value from the first stage, and only the draw is taken in the decision cycle. The interface states it.
- The partition tests exercise the in-flight term's part F (packets that fail after their decision) only with the reset settings, in ``test_reset_partition``, and T only through four queues held at their minimum, far below its largest value.
- The egress pool test keeps 2 to 6 replicas per packet. Seven and eight are not reached.
- A multi-cell packet whose first beat comes before a ``PORT_ENABLE`` clear and whose last beat comes after it is not tested, and neither is a mask that a pause storm leaves with one port at the top level (the admission testbench has the second).
- ``test_incast_partition`` (3 to 5 minutes), ``test_multicast_admission`` (2 to 3.5), ``test_partition_fill`` (2 to 3) and ``test_sched_full_port`` (2.5 to 6) take longer than the minute or two aimed at for a test module.
- The forms of ``test_sched_full_port`` with weights up to 128, and its 4x50G and 8x25G forms, run only with ``LTM_LONG=1`` (0.2 to 6.1 million cycles, up to about 90 minutes), and CI reports them as skipped. The 4x50G form with weights up to 128 has not been run.
- A weight-1 queue gets one quantum per round, so where a 50-round window starts is worth up to 2% of its share. With weights up to 128 the model's own error for that queue reaches 1.69% in 2x100G and 1.31% in 8x25G, which leaves the lightest queue little margin against the target.
- ``test_pfc_commit`` runs 8x25G only, with one partner delay (40 cycles).
- The watchdog and the guaranteed tier have no mutant row, because their shares of the 30 round to zero.
- Two-lane build: the mutant draws of M57 to M78 cannot land on the register block's mode check or the package's two-lane helpers, and reach few of ``ltm_top``'s per-half merges. The mode check is a statement of two lines and ``mode_legal`` sits in the package, neither of which the draw's operators take, and ``ltm_top`` has 12 candidate lines, as most of its lines are connections. The first form of the candidate rule took the else arms of ``LANES > 1`` branches (M67), so one of the 19 rows that remain changes nothing in the two-lane build.
- Two-lane build: admission's testbench checks a PFC arrival's id room (``arr_id_room``) only in ``test_tl_arrivals_only_with_charges``, where no ids are in use. With ids in use, the testbench does not check it.
- The top-level model decides a multicast packet that a pause storm leaves with one port as a unicast packet, while the interface keeps it multicast with one replica and all its cells shared. The two agree only while that queue's minimum is zero, as in ``test_watchdog``. The admission testbench models the interface's rule.
- The flush case of ``test_flush`` bounds the packets that start after a flush write by a count (at most four) and checks their order, but does not name the cycle each was picked in, and its write offsets reach both phases of the 2x100G slot pattern only.
- The bound on a flushed, aged, storm or port-down multicast cell (interface, Queue flush and port down) is a number of cycles only for an egress side that returns each address no later than its credit, because the interface lets the egress side keep an address after returning its credit and M then has no limit.
- While the multicast hold is up no port sends a multicast cell, so a flush of multicast packets under an unbroken stream of multicast returns lowers the multicast rate of every port by up to M + 8 cycles per flushed cell, because the hold is one signal for all ports and waits for every multicast address already sent.
- Failed packets queue in the maintenance walker behind flushed multicast cells, so under a multicast hold ``enq_ready`` can stay low for about M cycles once admission's hand-off is full, because partial chains are walked in order with the other work (``top.test_maint_release`` saw 554 cycles with M near 587).
- The aging bound of 512 cycles (interface, Aging) does not count the multicast hold. An aged head that waits for room in the maintenance walker's work queue behind multicast cells of a flush can wait up to 24 + M cycles longer per such cell. ``top.test_maint_release`` ages four heads inside a hold and checks them together against 4 x 512 cycles plus the walker's work, so no test measures one head past 512 cycles.
- ``formal.hold.emission`` proves the dequeue engine's side of the multicast hold, but the two proofs are joined only by reading ``ltm_top``, which connects the pool's hold flop to the dequeue engine and the engine's emission straight to the ports. No proof runs the pool and the dequeue engine as one model.
- The dequeue harness leaves the multicast hold undriven, which the proof front end takes as a free value, yet a hold stops a ready multicast cell for as long as it lasts (the hold harness covers such a cell). ``formal.deq.progress`` still passes at its new depth of 16 cycles. Why the hold never breaks its three-slot bound within that depth was not examined, and the hold should be an explicit free input with its cycles left out of the count.
- The assumptions of ``formal.maint.wait`` on admission (a drop offer held until taken, drops uncharged) and on the egress side (a multicast address returned only after it was sent, with the tag it left with) are not proved. Admission's are asserted in every simulation by ``ltm_admission_check``, and the egress side's is a rule for the block's user.
- ``test_maint_release`` sees the multicast hold only as a run of cycles without an emitted multicast cell (at least 3, or 6 in 8x25G beside its unicast ports), so a shorter hold adds nothing to the sum of M in its bound, and its bound adds a maintenance pop, 24 cycles and a link read per cell rather than overlapping them. Its check is therefore looser than the interface's bound, and the table's figures for an egress side that returns no later than its credit are checked by no test.
- The egress side and the walker releasing one cell in consecutive cycles is reached once per run of ``test_maint_release``, for the first flushed cell inside the first hold. The walker's release is not visible at the ports, so the test shows the order only through the stated mechanism and conservation, and no other offset between the two releases is swept.
- ``test_reset_partition`` fills the reset pool with lossy unicast only. With reset settings no priority is lossless, and multicast from reset is not tested.
- ``test_maint_release`` takes 1.5 to 3.5 minutes on the simulator and about 2.3 on Verilator, because each of its four cases runs the 16,384-cycle start-up sweep and the reset case runs it twice.
