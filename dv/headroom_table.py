"""Headroom per lossless group and the groups that fit, written out as the whole headroom document."""
import math

NUM_CELLS = 16384
CELL_BYTES = 256
MAX_FRAME = 9216
MAX_FRAME_CELLS = 36
WIRE_OVERHEAD = 20
CLOCK_HZ = 384e6
REACTION_CYCLES = 8
CABLE_NS_PER_M = 5.0

NUM_REPLICAS = 8192
MAX_REPLICAS = 8
ID_POOL = 512

# Beats before their decision and dropped cells on their way to the free list, per enqueue lane
UNCOUNTED = 9
TWO_LANES = 2

MODES = [(100, 2), (50, 4), (25, 8)]
TWO_LANE_MODES = [(100, 4), (50, 8)]
INCAST_SOURCES = 7
# Partner MAC response that the top-level incast tests add to the cable
TEST_RESPONSE_NS = 1000.0
CABLES = [(1, "1 m"), (100, "100 m"), (1000, "1 km"), (10000, "10 km")]
FRAMES = [64, MAX_FRAME]


def delay_cycles(metres, response_ns=0.0):
    """Cable both ways plus the partner's response, in cycles as the link partner counts them."""
    return math.ceil((2 * CABLE_NS_PER_M * metres + response_ns) * CLOCK_HZ / 1e9 - 1e-9)


def bytes_per_cycle(gbps):
    return gbps * 1e9 / 8 / CLOCK_HZ


def headroom(gbps, frame, delay):
    """Cells a lossless group takes after its XOFF decision, for frames of one size."""
    wire = bytes_per_cycle(gbps) * (REACTION_CYCLES + delay) + MAX_FRAME + WIRE_OVERHEAD
    frames = math.ceil(wire / (frame + WIRE_OVERHEAD) - 1e-9)
    return frames * math.ceil(frame / CELL_BYTES) + MAX_FRAME_CELLS


def frames_in_round_trip(gbps, frame, delay):
    """Frames a lossless group can receive after its XOFF decision, the partner's last one
    included."""
    wire = bytes_per_cycle(gbps) * (REACTION_CYCLES + delay) + MAX_FRAME + WIRE_OVERHEAD
    return math.ceil(wire / (frame + WIRE_OVERHEAD) - 1e-9) + 1


def id_headroom(gbps, delay):
    """Replica ids a lossless group takes after its XOFF decision, 64-byte frames to eight ports."""
    return MAX_REPLICAS * frames_in_round_trip(gbps, 64, delay)


def table(header, rows):
    widths = [max(len(r[i]) for r in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(c.ljust(w) for c, w in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def free_for_headroom(ports, lanes=1):
    """Cells left with no queue minimums, an ingress shared pool of one maximum frame per port
    and the in-flight term of a stream without errors (one packet under reception per ingress
    port). The egress pool is not part of the partition."""
    in_flight = ports * MAX_FRAME_CELLS + UNCOUNTED * lanes
    pool = ports * MAX_FRAME_CELLS
    return NUM_CELLS - in_flight - pool


def incast_in_flight(lanes=1):
    """In-flight term of the 8-port incast: one packet under reception per ingress port."""
    return 8 * MAX_FRAME_CELLS + UNCOUNTED * lanes


def longest_incast_cable(gbps, frame, lanes):
    """Longest cable in whole metres, up to 10 km, at which a 7:1 incast's headroom fits."""
    free = free_for_headroom(8, lanes)
    longest = None
    for metres in range(1, 10001):
        if INCAST_SOURCES * headroom(gbps, frame, delay_cycles(metres)) <= free:
            longest = metres
    return longest


def mode_rows(modes, lanes, incast_gbps):
    rows = []
    for metres, name in CABLES:
        delay = delay_cycles(metres)
        for frame in FRAMES:
            row = [name, f"{delay:,}", f"{frame:,}"]
            for gbps, ports in modes:
                cells = headroom(gbps, frame, delay)
                row += [f"{cells:,}", str(min(4, free_for_headroom(ports, lanes) // (cells * ports)))]
            incast = INCAST_SOURCES * headroom(incast_gbps, frame, delay)
            fits = incast <= free_for_headroom(8, lanes)
            row.append(f"{incast:,}" + ("" if fits else ", no"))
            row.append(f"{NUM_CELLS - incast - incast_in_flight(lanes):,}" if fits else "-")
            rows.append(row)
    return rows


def one_lane_tables():
    header = ["Cable", "Delay", "Frame"]
    for gbps, _ in MODES:
        header += [f"{gbps}G", "Fit"]
    header += ["7:1 at 25G", "Pool"]
    cells = table(header, mode_rows(MODES, 1, 25))

    id_header = ["Cable", "Delay"]
    for gbps, _ in MODES:
        id_header += [f"{gbps}G ids", "Groups"]
    id_rows = []
    for metres, name in CABLES:
        delay = delay_cycles(metres)
        row = [name, f"{delay:,}"]
        for gbps, _ in MODES:
            ids = id_headroom(gbps, delay)
            row += [f"{ids:,}", str((NUM_REPLICAS - ID_POOL) // ids)]
        id_rows.append(row)
    return cells, table(id_header, id_rows)


def two_lane_section():
    header = ["Cable", "Delay", "Frame"]
    for gbps, _ in TWO_LANE_MODES:
        header += [f"{gbps}G", "Fit"]
    header += ["7:1 at 50G", "Pool"]
    cells = table(header, mode_rows(TWO_LANE_MODES, TWO_LANES, 50))
    free = free_for_headroom(8, TWO_LANES)
    small = longest_incast_cable(50, 64, TWO_LANES)
    large = longest_incast_cable(50, MAX_FRAME, TWO_LANES)
    delay_small, delay_large = delay_cycles(small), delay_cycles(large)

    cables = [1, 100] + list(range(1000, 10001, 1000))
    same_with_response = all(
        (INCAST_SOURCES * headroom(50, MAX_FRAME, delay_cycles(metres)) <= free)
        == (INCAST_SOURCES * headroom(50, MAX_FRAME, delay_cycles(metres, TEST_RESPONSE_NS)) <= free)
        for metres in cables)
    response = ("A partner response of 1 us, which the test adds to every cable, leaves the same cables inside."
                if same_with_response else
                "A partner response of 1 us, which the test adds to every cable, changes which cables fit, so the "
                "test computes its own list.")
    incast_rows = []
    for metres in cables:
        delay = delay_cycles(metres)
        group = headroom(50, MAX_FRAME, delay)
        total = INCAST_SOURCES * group
        fits = total <= free
        name = f"{metres} m" if metres < 1000 else f"{metres // 1000} km"
        incast_rows.append([name, f"{delay:,}", f"{group:,}", f"{total:,}", "yes" if fits else "no",
                            f"{NUM_CELLS - total - incast_in_flight(TWO_LANES):,}" if fits else "-"])
    incast = table(["Cable", "Delay", "H per group", "7:1", "Fits", "Pool"], incast_rows)

    return f"""
Two-lane build
^^^^^^^^^^^^^^

The two-lane build runs 4x100G and 8x50G, and H follows the same formula at the port's rate. We keep the reaction at 8 cycles, which holds while the two-lane admission keeps the pipeline depth of the one-lane build, since a packet on lane 1 is decided in the same cycle as one accepted beside it on lane 0. The in-flight term of the partition counts both lanes. It holds one 36-cell packet under reception per ingress port as before, and we take the uncounted beats and dropped cells as 9 per lane, 18 in all. That leaves {free_for_headroom(4, TWO_LANES):,} cells for headroom in 4x100G and {free:,} in 8x50G. The columns are those of the first table. "7:1 at 50G" is the headroom of the seven 50G source groups of a 7:1 incast into one lossless class in 8x50G, and "Pool" is the ingress shared pool that is left for it ({incast_in_flight(TWO_LANES)} cells in flight).

{cells}

In 8x50G a 7:1 incast fits the buffer up to {small:,} m of cable with 64-byte frames (d = {delay_small:,} cycles, {INCAST_SOURCES * headroom(50, 64, delay_small):,} cells) and up to {large:,} m with 9,216-byte frames (d = {delay_large:,} cycles, {INCAST_SOURCES * headroom(50, MAX_FRAME, delay_large):,} cells). At 10 km it needs {INCAST_SOURCES * headroom(50, 64, delay_cycles(10000)):,} and {INCAST_SOURCES * headroom(50, MAX_FRAME, delay_cycles(10000)):,} cells, more than the {free:,} that are left, so 10 km is out of reach in 8x50G as it is in 8x25G (DR-13). The table below gives the incast of 9,216-byte frames at each kilometre, the frame size the top-level incast test sends and programs its headroom for. The test runs every cable in it that fits. {response}

{incast}"""


def main():
    cells, ids = one_lane_tables()
    parts = [HEADER, PART_ONE, cells, PART_TWO, ids, PART_THREE, two_lane_section(), PART_FOUR]
    print("\n".join(parts).rstrip())


# Text of the document around the tables
HEADER = ".. Generated by python3 dv/headroom_table.py > doc/headroom.rst. Edit the script, not this file.\n"

PART_ONE = """Headroom of a lossless group
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once a lossless group goes to XOFF, its link partner keeps sending until the pause takes effect, and everything it sends in that time lands in the group's headroom. The time has four parts: the block's own reaction (at most 8 cycles of 2.604 ns from the first beat's acceptance to ``pfc_xoff`` and ``pfc_send``), one maximum frame that may already be leaving on our side of the link ahead of the PFC frame, the cable both ways at 5 ns per metre, and the response time of the partner's MAC. The partner sends at its line rate throughout, and when it stops it may just have started a maximum frame, which adds another 36 cells.

We count the cable and the partner's response together as a delay of d cycles, the delay after which the top-level link partner applies a pause. With b the port's line rate in bytes per cycle and frames of f bytes, each taking f + 20 bytes of wire time and ceil(f / 256) cells, a group needs

   H = ceil((b x (8 + d) + 9,236) / (f + 20)) x ceil(f / 256) + 36 cells

where 9,236 bytes is the wire time of our maximum frame. Both ends of a link run at one rate, so that term is the same at every speed.

=========  ===========  ===================================================
Port rate  b (bytes)    H at 64 bytes (one cell per 84 wire bytes)
=========  ===========  ===================================================
100 Gb/s   32.552       ceil((32.552 x (8 + d) + 9,236) / 84) + 36
50 Gb/s    16.276       ceil((16.276 x (8 + d) + 9,236) / 84) + 36
25 Gb/s    8.138        ceil((8.138 x (8 + d) + 9,236) / 84) + 36
=========  ===========  ===================================================

At 9,216 bytes the same numerator is divided by 9,236 and the frame count multiplied by 36. Small frames need the most cells per byte on the wire, so 64 bytes is the worst case. A cable of L metres gives d = ceil(10 ns x L / 2.604 ns), 384 cycles per 100 m, and the partner's response time in cycles adds to it. For example, 10 km at 25 Gb/s is d = 38,400, and 8.138 x 38,408 + 9,236 = 321,801 bytes, which is 3,831 frames of 64 bytes and 3,867 cells with the partner's last frame.

The table below is generated by ``python3 dv/headroom_table.py`` with a partner response time of zero. It gives H per group for each breakout mode, and under "Fit" how many lossless groups per port (up to the four that ``LOSSLESS`` allows) fit on every port of the mode at once. The fit takes the smallest partition of the interface document's rule: queue minimums at zero, an ingress shared pool of one maximum frame per port, and an in-flight term of one 36-cell packet under reception per ingress port plus the 9 uncounted cells, for a stream without errors. The egress pool is not part of the partition. That leaves 16,231 cells for headroom in 2x100G, 16,087 in 4x50G and 15,799 in 8x25G. The column "7:1 at 25G" is the headroom of the seven 25G source groups of a 7:1 incast into one lossless class, and "Pool" is the ingress shared pool that is left for it in 8x25G with the same in-flight term (297 cells).
"""

PART_TWO = """
A 7:1 incast at 10 km with 64-byte frames does not fit (DR-13). Each 25G source needs about 3,870 cells of headroom, and the seven together need 27,069 cells, well over the 16,384-cell buffer. With 9,216-byte frames the same incast needs 9,072 cells and fits with an ingress pool of 7,015 cells, and at 1 km it fits at every frame size. The egress pool can stay at ``NUM_CELLS`` for such a partition, or be set lower to keep lossy queues from filling the buffer, since it takes nothing from the headroom (PR-1).

Replica ids of lossless multicast
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Multicast packets of a lossless group take replica ids as well as cells, up to eight per packet, and the ids have their own headroom (SR-3). The frames that can arrive after the XOFF decision are counted as above, plus one for the frame the partner may just have started, and each may take eight ids:

   ``G_MC_IDS.HEADROOM`` = 8 x (ceil((b x (8 + d) + 9,236) / (f + 20)) + 1)

The second table of ``python3 dv/headroom_table.py`` gives this for 64-byte frames, and under "Groups" how many lossless groups with multicast fit in the 8,192 ids of the full build next to a shared id pool (``MC_ID_POOL``) of 512 ids.
"""

PART_THREE = """
So small-frame lossless multicast is covered up to about 100 m for several groups and up to 1 km for one 25G or 50G group. Beyond that only lossy multicast, or lossless multicast of larger frames, fits, which is a capacity limit of the id pool like DR-13 for cells. Groups that never send multicast need no id headroom, and a lossy group's ``G_MC_IDS.LIMIT`` keeps lossy broadcasts from taking the whole shared id pool."""

PART_FOUR = """
Programming the settings
^^^^^^^^^^^^^^^^^^^^^^^^

``G_HEADROOM`` of a lossless group is H for its port's rate, the cable delay plus the partner's response time, and the smallest frame the priority carries (64 bytes unless that is known to be larger). The sum over all groups must still satisfy the partition inequality.

``G_XON_HYST`` decides how far below the shared limit a group waits before XON and has no effect on loss. About two maximum frames (72 cells) keep one frame's departure from toggling the pause. A hysteresis above the limit is harmless, because an empty group always returns to XON (SR-1).

One pause quanta is 512 bit times, which is 7.864 cycles at 25 Gb/s, 3.932 at 50 Gb/s and 1.966 at 100 Gb/s. The reset ``PFC_QUANTA`` of 65,535 therefore pauses the partner for 515,388, 257,694 and 128,847 cycles. ``PFC_REFRESH`` must be shorter than that expiry less the time a refresh frame takes to reach the partner, 8 + d cycles plus one maximum frame (1,135, 567 and 284 cycles at 25, 50 and 100 Gb/s). The reset value of 65,536 cycles meets this at every speed up to 10 km. A commit that changes either value sends a frame with the new quanta at once on every port in XOFF, so a new pair can be committed in one step, whatever the order of its writes.
"""


if __name__ == "__main__":
    main()
