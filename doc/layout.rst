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

The table gives the three layouts of the whole reduced build with these settings, on a shared machine. The first two ran on four threads or fewer. The second passed ``make pnr`` on an earlier RTL: synthesis took 171 s and the layout about 22 minutes, of which detailed routing took 6.4 minutes and closed after six iterations (31,819, 4,923, 1,153, 474, 257 and then 0 violations). The third is the current RTL, with the multicast hold and the split replica id path, on six threads: synthesis took 101 s and the layout about 13 minutes, of which detailed routing took 2.8 minutes.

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
     - as run 2, current RTL
     - 68
     - 0
     - 0
     - +138.1 ps
     - +15.4 ps
     - 475,391
     - 81,260 um2

The cells and area leave out fillers and tap cells, and the area includes the macros. Setup slack at the fast corner was +754.3 ps in run 2 and +733.1 ps in run 3, and hold slack at the slow corner +42.2 ps and +44.9 ps.

The routed netlists of runs 2 and 3 (``6_final.v``) were each proved equal to the RTL they were built from (``make eqcheck``, 5 and 7.4 minutes on four threads). From unknown values each leaves reset with every control output known, from the first cycle after reset through cycle 2,248, and raises ``init_done`` 2,048 cycles after reset (``make gls-reset``).

The throughput test passes on the routed netlists of runs 2 and 3 in two-state simulation from a random start state, at 1.0000 enqueue beats and cells emitted per cycle over 20,000 cycles in every breakout mode (``make gls``, 13 and 18 minutes with the model's build).
