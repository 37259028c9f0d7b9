"""The buffer partition of the ingress view and its in-flight term."""
from .params import MAX_PKT_CELLS

# Beats accepted and not yet decided, and cells of dropped beats on their way to the free list
UNDECIDED_AND_DROPPED = 9
# Packets that failed after their decision, whose linked cells wait for the maintenance walker
FAILED_PACKETS = 12
# Released cells on each of the two release ports not yet taken off the counts
RELEASES_NOT_COUNTED = 2 * 3
# Flushed, aged, storm or port-down packets queued for the maintenance walker
MAINTENANCE_PACKETS = 9
# Picked cells not yet emitted, per enabled port, by breakout mode
PICKED_NOT_EMITTED = {0: 39, 1: 38, 2: 37}
# Addresses an ingress side holds in the interface's partition example, used for the reset pool
RESET_INGRESS_HELD = 32


def ingress_held(ingress):
    """Addresses the ingress agent can hold: its pointer store and the beat each lane offers."""
    return ingress.max_hold + getattr(ingress, "lanes", 1)


def in_flight_cells(ingress, errors=False, reserved_ports=0, mode=0, egress_held=0):
    """The term A + 9 + F + T. F only for a stream with failing packets, and T only with
    queue minimums: reserved_ports enabled ports, egress_held cells the egress side can
    hold between egr_valid and the release. The two-lane build doubles the 9 and F."""
    lanes = getattr(ingress, "lanes", 1)
    cells = ingress_held(ingress) + lanes * UNDECIDED_AND_DROPPED
    if errors:
        cells += lanes * FAILED_PACKETS * MAX_PKT_CELLS
    if reserved_ports:
        cells += (reserved_ports * PICKED_NOT_EMITTED[int(mode)] + egress_held + RELEASES_NOT_COUNTED
                  + MAINTENANCE_PACKETS * MAX_PKT_CELLS)
    return cells


def ingress_pool_left(num_cells, headroom, in_flight, queue_minimums=0):
    """The largest INGRESS_POOL the partition allows."""
    return num_cells - queue_minimums - headroom - in_flight


def reset_ingress_pool(num_cells, lanes=1):
    """INGRESS_POOL after reset: the partition with no minimums or headroom, failing packets
    allowed and an ingress side holding RESET_INGRESS_HELD addresses on each lane."""
    in_flight = lanes * (RESET_INGRESS_HELD + UNDECIDED_AND_DROPPED + FAILED_PACKETS * MAX_PKT_CELLS)
    return max(0, ingress_pool_left(num_cells, 0, in_flight))
