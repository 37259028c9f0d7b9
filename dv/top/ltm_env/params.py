"""Sizes, encodings and field layouts seen at the ports of Ludza-TM."""
from dataclasses import dataclass
from enum import IntEnum

CELL_BYTES = 256
MAX_PKT_BYTES = 9216
MAX_PKT_CELLS = 36
LEN_W = 14
NUM_PORTS = 8
NUM_CLASSES = 8
NUM_PRIS = 8
NUM_QUEUES = NUM_PORTS * NUM_CLASSES
NUM_GROUPS = NUM_PORTS * NUM_PRIS
MIN_QUANTUM = 18432
MAX_QUANTUM = (1 << 20) - 1
RESET_CREDIT_DEPTH = 16
SUB_ROUNDS = 128

# Clock, 384 MHz
CLOCK_PS = 2604


class Mode(IntEnum):
    M2X100G = 0
    M4X50G = 1
    M8X25G = 2


class Event(IntEnum):
    ADMIT = 0
    NO_SOP = 1
    SOP_INSIDE = 2
    CELL_COUNT = 3
    BAD_LEN = 4
    EMPTY_MASK = 5
    PORT_DOWN = 6
    DISCARD = 7
    MCAST = 8
    THRESHOLD = 9


DROP_EVENTS = (Event.BAD_LEN, Event.EMPTY_MASK, Event.MCAST, Event.PORT_DOWN,
               Event.DISCARD, Event.THRESHOLD)


# Port speeds by mode code in the one-lane and the two-lane build; the codes keep their
# values, so code 1 is 4x50G in one and 4x100G in the other
MODE_NAMES = {1: {Mode.M2X100G: "2x100G", Mode.M4X50G: "4x50G", Mode.M8X25G: "8x25G"},
              2: {Mode.M4X50G: "4x100G", Mode.M8X25G: "8x50G"}}
MODE_4X100G = Mode.M4X50G
MODE_8X50G = Mode.M8X25G


def ports_of_mode(mode):
    return {Mode.M2X100G: 2, Mode.M4X50G: 4, Mode.M8X25G: 8}[Mode(mode)]


def mode_legal(mode, lanes=1):
    return mode in MODE_NAMES[lanes]


def reset_mode(lanes=1):
    return Mode.M2X100G if lanes == 1 else MODE_4X100G


def mode_name(mode, lanes=1):
    return MODE_NAMES[lanes].get(mode, f"code {int(mode)}")


def lane_of_port(src_port):
    """Enqueue lane of an ingress port in the two-lane build."""
    return src_port % 2


def half_of_port(port):
    """Dequeue half of an egress port in the two-lane build."""
    return port % 2


def half_of_queue(queue):
    return (queue >> 3) & 1


def cells_of_len(length):
    return (length + CELL_BYTES - 1) // CELL_BYTES


def queue_of(port, tc):
    return port * NUM_CLASSES + tc


def group_of(src_port, pri):
    return src_port * NUM_PRIS + pri


def line_rate_bytes_per_cycle(mode, lanes=1):
    """Egress line rate of one port in bytes per core clock cycle."""
    port_bits_per_second = 200e9 * lanes / ports_of_mode(mode)
    return port_bits_per_second / 8 * CLOCK_PS * 1e-12


@dataclass(frozen=True)
class Tag:
    mcast: int = 0
    rcount_m1: int = 0
    src_port: int = 0
    pri: int = 0
    resv: int = 0

    WIDTH = 11

    def pack(self):
        return ((self.mcast << 10) | (self.rcount_m1 << 7) | (self.src_port << 4)
                | (self.pri << 1) | self.resv)

    @classmethod
    def unpack(cls, value):
        return cls(mcast=(value >> 10) & 1, rcount_m1=(value >> 7) & 7,
                   src_port=(value >> 4) & 7, pri=(value >> 1) & 7, resv=value & 1)
