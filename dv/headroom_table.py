"""Headroom per lossless group and the groups that fit, printed as the table of the headroom document."""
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

# Beats before their decision and dropped cells on their way to the free list
UNCOUNTED = 9

MODES = [(100, 2), (50, 4), (25, 8)]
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


def print_table(header, rows):
    widths = [max(len(r[i]) for r in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    print(rule)
    print("  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(c.ljust(w) for c, w in zip(row, widths)).rstrip())
    print(rule)
    print()


def free_for_headroom(ports):
    """Cells left with no queue minimums, an ingress shared pool of one maximum frame per port
    and the in-flight term of a stream without errors (one packet under reception per ingress
    port). The egress pool is not part of the partition."""
    in_flight = ports * MAX_FRAME_CELLS + UNCOUNTED
    pool = ports * MAX_FRAME_CELLS
    return NUM_CELLS - in_flight - pool


def incast_in_flight():
    """In-flight term of the 8x25G incast: one packet under reception per ingress port."""
    return 8 * MAX_FRAME_CELLS + UNCOUNTED


def main():
    header = ["Cable", "Delay", "Frame"]
    for gbps, _ in MODES:
        header += [f"{gbps}G", "Fit"]
    header += ["7:1 at 25G", "Pool"]
    rows = []
    for metres, name in CABLES:
        delay = delay_cycles(metres)
        for frame in FRAMES:
            row = [name, f"{delay:,}", f"{frame:,}"]
            for gbps, ports in MODES:
                cells = headroom(gbps, frame, delay)
                row += [f"{cells:,}", str(min(4, free_for_headroom(ports) // (cells * ports)))]
            incast = 7 * headroom(25, frame, delay)
            pool = NUM_CELLS - incast - incast_in_flight()
            row.append(f"{incast:,}" + ("" if incast <= free_for_headroom(8) else ", no"))
            row.append(f"{pool:,}" if incast <= free_for_headroom(8) else "-")
            rows.append(row)
    print_table(header, rows)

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
    print_table(id_header, id_rows)

    for gbps, ports in MODES:
        print(f"{gbps}G: {bytes_per_cycle(gbps):.3f} bytes per cycle, "
              f"{free_for_headroom(ports):,} cells free for headroom with {ports} ports")


if __name__ == "__main__":
    main()
