"""Register map, as given in the interface document's register section."""
from dataclasses import dataclass

from .params import MIN_QUANTUM, NUM_GROUPS, NUM_PORTS, NUM_QUEUES, RESET_CREDIT_DEPTH

MODE = 0x0000
PORT_ENABLE = 0x0004
PORT_DRAINED = 0x0008
DWRR_QUANTUM = 0x000C
QUEUE_FLUSH = 0x0010
FLUSH_DONE_LO = 0x0014
FLUSH_DONE_HI = 0x0018
STATUS = 0x0020
FREE_CELLS = 0x0024
INT_STATUS = 0x0030
INT_ENABLE = 0x0034

STATUS_INIT_DONE = 1 << 0
STATUS_POOL_EMPTY = 1 << 1

COUNTER_BASE = 0x0100
NUM_COUNTERS = 12
COUNTER_NAMES = ["CNT_ADMIT", "CNT_NO_SOP", "CNT_SOP_INSIDE", "CNT_CELL_COUNT", "CNT_BAD_LEN",
                 "CNT_EMPTY_MASK", "CNT_PORT_DOWN", "CNT_DISCARD", "CNT_MCAST", "CNT_THRESHOLD",
                 "CNT_REL_EARLY", "CNT_CREDIT_EARLY"]

CREDIT_DEPTH_BASE = 0x0200
DWRR_WEIGHT_BASE = 0x0400
QUEUE_STATS_BASE = 0x1000
GROUP_STATS_BASE = 0x1400
STATS_STRIDE = 16

INT_STATUS_BITS = 11
INT_STATUS_MASK = (1 << INT_STATUS_BITS) - 1

# Reserved ranges, every access answered with pslverr
RESERVED_RANGES = [(0x0300, 0x03FF), (0x0500, 0x07FF), (0x0800, 0x0BFF), (0x0C00, 0x0FFF),
                   (0x1800, 0x1FFF), (0x2000, 0x2FFF), (0x3000, 0x3FFF)]


def counter(index):
    return COUNTER_BASE + 4 * index


def credit_depth(port):
    return CREDIT_DEPTH_BASE + 4 * port


def dwrr_weight(queue):
    return DWRR_WEIGHT_BASE + 4 * queue


def queue_stats(queue):
    """Q_PACKETS, Q_RESV_CELLS, Q_SHARED_CELLS."""
    base = QUEUE_STATS_BASE + STATS_STRIDE * queue
    return base, base + 4, base + 8


def group_stats(group):
    """G_RESV_CELLS, G_SHARED_CELLS, G_HEADROOM_CELLS."""
    base = GROUP_STATS_BASE + STATS_STRIDE * group
    return base, base + 4, base + 8


@dataclass(frozen=True)
class Register:
    name: str
    addr: int
    access: str
    reset: int = None
    stats: bool = False


def register_list():
    """Every mapped register with its access type and reset value (None for a live value)."""
    regs = [
        Register("MODE", MODE, "RW", 0),
        Register("PORT_ENABLE", PORT_ENABLE, "RW", 0),
        Register("PORT_DRAINED", PORT_DRAINED, "RO"),
        Register("DWRR_QUANTUM", DWRR_QUANTUM, "RW", MIN_QUANTUM),
        Register("QUEUE_FLUSH", QUEUE_FLUSH, "WO", 0),
        Register("FLUSH_DONE_LO", FLUSH_DONE_LO, "RO", 0xFFFFFFFF),
        Register("FLUSH_DONE_HI", FLUSH_DONE_HI, "RO", 0xFFFFFFFF),
        Register("STATUS", STATUS, "RO"),
        Register("FREE_CELLS", FREE_CELLS, "RO"),
        Register("INT_STATUS", INT_STATUS, "RW1C", 0),
        Register("INT_ENABLE", INT_ENABLE, "RW", 0),
    ]
    for index, name in enumerate(COUNTER_NAMES):
        regs.append(Register(name, counter(index), "RO", 0))
    for port in range(NUM_PORTS):
        regs.append(Register(f"CREDIT_DEPTH{port}", credit_depth(port), "RW", RESET_CREDIT_DEPTH))
    for queue in range(NUM_QUEUES):
        regs.append(Register(f"DWRR_WEIGHT{queue}", dwrr_weight(queue), "RW", 1))
    for queue in range(NUM_QUEUES):
        for offset, name in zip(queue_stats(queue), ("Q_PACKETS", "Q_RESV_CELLS", "Q_SHARED_CELLS")):
            regs.append(Register(f"{name}{queue}", offset, "RO", 0, stats=True))
    for group in range(NUM_GROUPS):
        for offset, name in zip(group_stats(group), ("G_RESV_CELLS", "G_SHARED_CELLS", "G_HEADROOM_CELLS")):
            regs.append(Register(f"{name}{group}", offset, "RO", 0, stats=True))
    return regs


def is_mapped(addr):
    return any(reg.addr == addr for reg in register_list())
