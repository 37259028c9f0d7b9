Layout of the reduced build
===========================

The reduced build is placed and routed whole on ASAP7 at 384 MHz from ``pnr/config.mk`` and ``syn/ltm_top.sdc`` (``make pnr``). Its RAMs sit in 68 macros (62 ``fakeregfile_128x64`` and 6 ``fakeram7_128x64``), which we stand in columns along the left and right core edges. A left column is mirrored (MY) so that its pin edge faces right, and a right column keeps R0 so that its pin edge faces left. Every pin edge therefore looks into a 14 um channel or into the core, never onto the pin edge of another macro. Macros in a column are 2 um apart.

Pin edge of the macros
----------------------

Both macro types carry every signal pin on one short edge, as 24 nm squares of M4 at 144 nm pitch (210 pins on the 33.6 um edge of the register file). Over the rest of the macro M1 to M3 are blocked, and M4 is blocked from 100 nm inside the edge. The macro's own M4 supply stripes run across it and end 48 nm inside the edge, which is 24 nm past the inner side of the pins. A pin can be reached only by an M4 wire from outside or by a via up to M5.

The router enters most pins with a via to M5 on an M5 track (48 nm pitch, 12 nm offset from the die origin). The via's M4 pad is 46 nm long, so where the track crosses the pin the pad reaches to within 13 nm of the stripe end, closer than the spacing rules allow. Which track the via takes depends only on the macro's x position. We therefore put the outer pin edge exactly on an M5 track: the via there sits half outside the macro and covers the pin, and the next track inside lies 48 nm in, past the pin. The y origin of every macro is a multiple of 48 nm, which keeps each pin row on an M4 track.

We also stop the standard-cell rows 4 um from the sides of a macro (``MACRO_ROWS_HALO_X``), where the platform uses 2 um. The extra width gives the M5 wires that leave the pin vias room to spread before they meet the cells. Finally, V4 is blocked for the routers in a strip just inside every pin edge, as described below.

Trial column
------------

We found these settings on a small block of its own, run through the same flow, platform and corners as the reduced build. It holds twelve register files behind the RAM wrapper (a 128 x 768 array) with a register on every macro input and output, about 6,100 cells on a die of 100 x 152 um. The macro placement script places them in three columns of four: a left column whose pin edge faces the back of a second left column across the channel, that second column, and a right column facing the core. One layout takes 3 to 12 minutes.

Every violation in these runs lay within 1 um of a pin edge. The first run is the column as placed before, with the x position of each macro left where the column put it. In the runs on the pin-edge offset, the offset is the distance from the outer pin edge to the nearest M5 track outside the macro.

.. list-table::
   :header-rows: 1

   * - Run
     - Change against the run above it
     - Router violations
     - By layer and type
   * - 1
     - macro x as placed before, rows 2 um from the macros
     - 926
     - M4: 256 spacing, 253 end-of-line spacing, 250 shorts, 162 end-of-line keep-out, 1 minimum area. M5: 3. V4: 1. Of these, 922 lie at the one column whose pin edge sits 24 nm inside a track, so that the next track runs along the inner side of the pins.
   * - 2
     - track 36 nm outside the pin edge, so that the next track crosses the pin centres
     - 5,077
     - M4: 2,644 spacing, 799 end-of-line spacing, 592 end-of-line keep-out, 397 corner spacing, 312 shorts. M5: 284. M6: 15. V5: 31. V6: 3.
   * - 3
     - track 12 nm outside the pin edge
     - 57
     - M4: 14 spacing, 14 end-of-line spacing, 14 shorts, 6 end-of-line keep-out. M5: 7. V4: 2.
   * - 4
     - pin edge on a track
     - 45
     - M5: 16 end-of-line keep-out, 7 end-of-line spacing, 6 spacing, 1 corner spacing. V4: 15 cut spacing.
   * - 5
     - rows 3 um from the macros
     - 26
     - M5: 10 end-of-line keep-out, 4 end-of-line spacing, 2 spacing, 2 shorts. V4: 8 cut spacing.
   * - 6
     - rows 4 um from the macros (the committed settings)
     - 0
     - 
   * - 7
     - channel of 10 um instead of 14 um
     - 0
     - 
   * - 8
     - placement density 0.70 instead of 0.55, channel 14 um
     - 0
     - 
   * - 9
     - macro x as placed before, rows 4 um from the macros
     - 487
     - M4: 473 spacing to fixed shapes, 13 same-net spacing. M5: 1. Of these, 458 lie at the column whose pin edge sits 24 nm inside a track, as in run 1.

   * - 10
     - pin edge on a track, rows 2 um from the macros, V4 blocked just inside every pin edge
     - 0
     - 

Run 9 shows that the wider row halo does not stand in for the pin-edge rule. In runs 4 and 5 all three columns kept the pin edge on a track, and what was left at 2 and 3 um of row halo were collisions between the M5 stubs of neighbouring pin vias (V4 cut spacing and M5 end-of-line rules). Run 10 removes them at the platform's 2 um halo by keeping the router off the M5 track that lies 48 nm inside the edge (next section), so the committed settings, which have both, close with one step to spare.

Vias inside the pin edge
------------------------

The first layout of the whole block with the two settings above (on the RTL before the counter RAM moved to five register files) still had 8,734 violations after the fifth router iteration, where we stopped it, 7,563 of them M4 spacing to fixed shapes. They lay at every register-file column, on the M4 tracks beside the supply stripe ends, with the wire starting 48 nm inside the pin edge. The M4 stripes are 96 nm wide, so the wide-metal spacing of 72 nm holds around their ends. In the crowded channels of the whole block the router brought wires down from M5 on the track 48 nm inside the edge, above the macro, where no via pad clears the stripe ends. We now block V4 from 300 nm to 48 nm inside every pin edge before global routing (``pnr/pin_vias.tcl``). The via on the track at the edge keeps its cut spacing of 34 nm to the blockage, and the flow deletes routing obstructions before it writes the layout. The ``fakeram7_128x64`` macros, whose M4 obstruction reaches the pins, had 2 of those violations, although an M5 supply strap of the core grid falls on the pin edge of four of them.

Whole block
-----------

The table gives the four layouts of the whole reduced build with these settings, on a shared machine. The first two ran on four threads or fewer. The second passed ``make pnr`` on an earlier RTL: synthesis took 171 s and the layout about 22 minutes, of which detailed routing took 6.4 minutes and closed after six iterations (31,819, 4,923, 1,153, 474, 257 and then 0 violations). The third is the RTL of release 1.0, with the multicast hold and the split replica id path, on six threads: synthesis took 101 s and the layout about 13 minutes, of which detailed routing took 2.8 minutes. The fourth is the current RTL, which has the ``LANES`` generate blocks of the two-lane build, on three threads of a heavily loaded machine: synthesis took 306 s and the layout 61 minutes, of which detailed routing took 10.6 minutes and closed after eight iterations (33,064, 6,187, 2,301, 2,855, 1,138, 16, 6 and then 0 violations).

.. list-table::
   :header-rows: 1

   * - Run
     - Settings
     - Macros
     - Router violations
     - Unrouted nets
     - Setup slack, slow corner
     - Hold slack, fast corner
     - Cells
     - Area
   * - 1
     - pin edge on an M5 track, rows 4 um from the macros
     - 72
     - 8,734 when stopped after the fifth iteration
     - not reached
     - +178.8 ps after global routing
     - not reached
     - not reached
     - not reached
   * - 2
     - as run 1, and V4 blocked inside the pin edges
     - 68
     - 0
     - 0
     - +139.6 ps
     - +15.2 ps
     - 495,736
     - 82,760 um2
   * - 3
     - as run 2, RTL of release 1.0
     - 68
     - 0
     - 0
     - +138.1 ps
     - +15.4 ps
     - 475,391
     - 81,260 um2
   * - 4
     - as run 2, current RTL
     - 68
     - 0
     - 0
     - +158.8 ps
     - +17.1 ps
     - 444,376
     - 78,730 um2

The cells and area leave out fillers and tap cells, and the area includes the macros. Setup slack at the fast corner was +754.3 ps, +733.1 ps and +747.3 ps in runs 2, 3 and 4, and hold slack at the slow corner +42.2 ps, +44.9 ps and +42.1 ps. The worst setup path of run 4 runs from the APB address input (``paddr``) into the register block's write flag.

Run 4 and the two-lane layout below were made again at commit 5d0e199, whose layout summary fails on negative setup or hold slack, worst or total, at either corner. Both passed it with the figures given here, and with a total negative slack of 0 for setup and hold at both corners. The two ran side by side on four threads each: synthesis took 59 and 81 s and the layouts 7 and 11 minutes. Their routed netlists were proved equal to the RTL (``make eqcheck``, 4.7 minutes, and ``make eqcheck-two_lane``, 6.5 minutes), and both pass the gate-level checks below.

The routed netlists of runs 2 and 3 (``6_final.v``) were each proved equal to the RTL they were built from (``make eqcheck``, 5 and 7.4 minutes on four threads). That of run 4 was proved equal to the current RTL, whose admission lost its one-lane aliases after the layout's synthesis, against a reference written again by ``make eqcheck-ref`` (14 s), in 8.9 minutes on three threads. From unknown values each leaves reset with every control output known, from the first cycle after reset through cycle 2,248, and raises ``init_done`` 2,048 cycles after reset (``make gls-reset``).

The throughput test passes on the routed netlists of runs 2, 3 and 4 in two-state simulation from a random start state, at 1.0000 enqueue beats and cells emitted per cycle over 20,000 cycles in every breakout mode (``make gls``, 13, 18 and 14 minutes with the model's build).

Two-lane build
--------------

The reduced two-lane build (``rtl/ltm_two_lane_reduced.f``) is laid out by ``make pnr-two_lane`` from ``pnr/config_two_lane.mk`` and the same ``syn/ltm_top.sdc``, in ``build/pnr-two_lane``, to the same criteria at both corners. Its config reads the one-lane config and changes only the defines, the design's name and the core utilization, so the corners, halos, channels, hooks and pin-edge settings are the same. ``make eqcheck-two_lane``, ``make gls-two_lane`` (with ``test_tl_throughput``) and ``make gls-reset-two_lane`` run the checks above on its netlist.

Each dequeue half keeps its own queue link manager with one packet link and one cell link RAM per enqueue lane, the release counts are kept once per pair of writing and reading lanes, and each lane has its own replica FIFO and its own list of replica ids. That gives 231 macros, over three times as many as the one-lane build:

.. list-table::
   :header-rows: 1

   * - Array
     - Reduced size
     - Macros
     - Fill
   * - Free list
     - 512 x 44
     - 4 ``fakeram7_128x64``
     - 69%
   * - Replica ids
     - 2 x 128 x 36
     - 2 ``fakeram7_128x64``
     - 56%
   * - Release counts
     - 4 x 2,048 x 3
     - 4 ``fakeregfile_128x64``
     - 75%
   * - Cell link
     - 4 x 2,048 x 11
     - 16 ``fakeregfile_128x64``
     - 69%
   * - Packet link
     - 4 x 3,072 x 83
     - 192 ``fakeregfile_128x64``
     - 65%
   * - Replica FIFO
     - 2 x 512 x 58
     - 8 ``fakeregfile_128x64``
     - 91%
   * - Per-queue counters
     - 128 x 288
     - 5 ``fakeregfile_128x64``
     - 90%
   * - All
     -
     - 231 (6 ``fakeram7_128x64``, 225 ``fakeregfile_128x64``)
     - 67%

The packet link entry is 13 bits wider than in the one-lane build because it carries the append stamp.

The columns are built by the same script with one change. Filled in turn from the left and the right, as in the one-lane build, each packet link copy of 48 macros would be split over both sides of the die, and its read data would cross the core. So in the two-lane build every macro of dequeue half 0 stands on the left and every macro of half 1 on the right, and the shared arrays (free list, replica ids, release counts, replica FIFOs and counters) fill the innermost columns. The one-lane build has no macro of a second half, so its placement is exactly as before. With 16 register files to a column, the left side holds eight columns and reaches 175 um into the core, and the right side seven columns and 143 um.

At the one-lane utilization of 50% the core would be 532 um wide, and the cells would have about 130,000 um2 between and beside the columns for their 77,000 um2, above the placement density of 0.55. ``CORE_UTILIZATION`` is therefore 44%, which gives a die of 572 x 572 um with about 250 um of core between the innermost columns.

The pin-edge rules of the sections above are applied to each macro on its own (outer pin edge on an M5 track, rows 4 um from the macro sides, V4 blocked inside every pin edge), so they carry over unchanged to the 231 macros. What is new is the number of columns whose wires must cross the inner ones: a column of the outer half of a side sends its pin wires over up to seven other columns on M5 and above.

One layout of the current RTL was made, on three threads of a shared machine, and it passed ``make pnr-two_lane`` at the first attempt. Synthesis took 968 s and the layout 32 minutes (floorplan 1.2, placement 10.0, clock tree 6.3, routing 10.4 and finish 4.4 minutes). Detailed routing took 6.6 minutes and closed after eight iterations (62,300, 12,700, 4,421, 2,075, 1,228, 46, 3 and then 0 violations). After global routing 0.4% of the die was above the detailed router's capacity, with the tightest spot in the core between the columns rather than at a pin edge. The run times of the two builds are not comparable, because the machine was far more heavily loaded during the one-lane run 4.

.. list-table::
   :header-rows: 1

   * - Build
     - Die
     - Macros
     - Router violations
     - Unrouted nets
     - Setup slack, slow corner
     - Hold slack, fast corner
     - Cells
     - Area
   * - Reduced (run 4 above)
     - 389 x 389 um
     - 68
     - 0
     - 0
     - +158.8 ps
     - +17.1 ps
     - 444,376
     - 78,730 um2
   * - Reduced two-lane
     - 572 x 572 um
     - 231
     - 0
     - 0
     - +157.9 ps
     - +10.1 ps
     - 685,938
     - 152,840 um2

Setup slack at the fast corner was +740.0 ps and hold slack at the slow corner +35.8 ps. The worst setup path runs from lane 0's ``enq_valid`` input into the input skid of lane 0's admission, and the worst hold path lies inside the release counts. Hold repair after the clock tree added 40,541 buffers, against 11,106 in the one-lane run 4.

The routed two-lane netlist was proved equal to the current RTL, with the 231 macros compared at their pins (``make eqcheck-two_lane``, 11.8 minutes on three threads). From unknown values it leaves reset with every control output known from the first cycle after reset through cycle 2,248, and raises ``init_done`` 2,048 cycles after reset (``make gls-reset-two_lane``, in which the reset testbench takes the build's lane count from the package).

The two-lane throughput test (``test_tl_throughput``) passes on the routed two-lane netlist in two-state simulation from a random start state, in 4x100G and 8x50G, at 1.0000 enqueue beats per cycle on each lane and 1.0000 cells per cycle from each half over 20,000 cycles, with ``enq_ready`` never low (``make gls-two_lane``, 16 minutes with the model's build).

