"""Register map, as given in the interface document's register section."""
from dataclasses import dataclass

from .params import MIN_QUANTUM, NUM_CLASSES, NUM_GROUPS, NUM_PORTS, NUM_QUEUES, RESET_CREDIT_DEPTH
from .partition import reset_ingress_pool

# Cells of the full build
FULL_NUM_CELLS = 16384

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
NUM_COUNTERS = 17
COUNTER_NAMES = ["CNT_ADMIT", "CNT_NO_SOP", "CNT_SOP_INSIDE", "CNT_CELL_COUNT", "CNT_BAD_LEN",
                 "CNT_EMPTY_MASK", "CNT_PORT_DOWN", "CNT_DISCARD", "CNT_MCAST", "CNT_THRESHOLD",
                 "CNT_REL_EARLY", "CNT_CREDIT_EARLY", "CNT_LOSSLESS_DROP", "CNT_ECN_MARK",
                 "CNT_ECN_DROP", "CNT_AGED", "CNT_WD_DROP"]
CNT_ADMIT = 0
CNT_THRESHOLD = 9
CNT_LOSSLESS_DROP = 12
CNT_ECN_MARK = 13
CNT_ECN_DROP = 14
CNT_AGED = 15
CNT_WD_DROP = 16

CREDIT_DEPTH_BASE = 0x0200
DWRR_WEIGHT_BASE = 0x0400
QUEUE_STATS_BASE = 0x1000
GROUP_STATS_BASE = 0x1400
STATS_STRIDE = 16

INT_STATUS_BITS = 13
INT_STATUS_MASK = (1 << INT_STATUS_BITS) - 1
# Two-lane build only
INT_WRONG_LANE = 1 << 13
CNT_WRONG_LANE = 17
INT_LOSSLESS_DROP = 1 << 11
INT_STORM = 1 << 12

# No range is reserved any more
RESERVED_RANGES = []

# Pause-storm watchdog (settings shadowed)
WD_TIMEOUT = 0x1800
WD_STATUS_LO = 0x1804
WD_STATUS_HI = 0x1808
WD_RESTORE = 0x180C
WD_MAX = (1 << 24) - 1

# Per-queue 48-bit counters, low word then high word
QUEUE_COUNTER_BASE = 0x3000
QUEUE_COUNTER_STRIDE = 128
QUEUE_COUNTER_NAMES = ["Q_ENQ_PKTS", "Q_ENQ_BYTES", "Q_MARK_PKTS", "Q_MARK_BYTES", "Q_DROP_BYTES",
                       "Q_DROP_THRESHOLD", "Q_DROP_LOSSLESS", "Q_DROP_STREAM", "Q_DROP_PORT_DOWN",
                       "Q_DROP_AGED", "Q_DROP_STORM"]
COUNTER_WINDOW_END = 0x5000

# Watermarks, kept beside the statistics
WATERMARK_OFFSET = 0xC

# Commit, pools and admission thresholds (shadowed)
COMMIT = 0x2000
EGRESS_POOL = 0x2004
INGRESS_POOL = 0x2008
EGRESS_USED = 0x200C
INGRESS_USED = 0x2010
Q_MIN_BASE = 0x2100
Q_ALPHA_BASE = 0x2200
G_ALPHA_BASE = 0x2300
G_HEADROOM_BASE = 0x2400
G_XON_HYST_BASE = 0x2500
ECN_BASE = 0x2600
ECN_STRIDE = 16
ECN_CTRL_BASE = 0x2A00

# Replica ids (shadowed settings, live use)
MC_ID_POOL = 0x2014
MC_IDS_USED = 0x2018
G_MC_IDS_BASE = 0x2B00
G_MC_IDS_USED_BASE = 0x2C00
MC_IDS_FIELD_MASK = 0x3FFF
MC_IDS_HEADROOM_SHIFT = 16

ALPHA_MAX_CODE = 10
ALPHA_NO_LIMIT = 15
ECN_CTRL_ENABLE = 1 << 0
ECN_CTRL_DROP = 1 << 1

# PFC settings (shadowed) and XOFF state
LOSSLESS_BASE = 0x0C00
PFC_QUANTA_BASE = 0x0C20
PFC_REFRESH_BASE = 0x0C40
PFC_XOFF_LO = 0x0C60
PFC_XOFF_HI = 0x0C64
RESET_PFC_QUANTA = 0xFFFF
RESET_PFC_REFRESH = 65536
MAX_LOSSLESS_BITS = 4

# Scheduler tiers and aging (shadowed)
STRICT_CLASSES_BASE = 0x0500
GUAR_PERIOD_BASE = 0x0520
GUAR_BYTES_BASE = 0x0600
AGE_TICK = 0x0700
AGE_LIMIT_BASE = 0x0720
RESET_GUAR_PERIOD = 65536
RESET_AGE_TICK = 384

# Shapers (shadowed)
P_SHAPE_BASE = 0x0300
Q_SHAPE_BASE = 0x0800
SHAPE_STRIDE = 8
RESET_SHAPE_BURST = 18432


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


def queue_counter(queue, index):
    """Low and high word of per-queue counter index (0 to 10) of a queue."""
    low = QUEUE_COUNTER_BASE + QUEUE_COUNTER_STRIDE * queue + 8 * index
    return low, low + 4


def q_watermark(queue):
    """Q_WATERMARK, in the word after the queue's statistics."""
    return QUEUE_STATS_BASE + STATS_STRIDE * queue + WATERMARK_OFFSET


def g_watermark(group):
    """G_WATERMARK, in the word after the group's statistics."""
    return GROUP_STATS_BASE + STATS_STRIDE * group + WATERMARK_OFFSET


def g_mc_ids(group):
    return G_MC_IDS_BASE + 4 * group


def g_mc_ids_value(limit, headroom):
    """G_MC_IDS word: shared id limit in LIMIT, id headroom in HEADROOM."""
    return limit | (headroom << MC_IDS_HEADROOM_SHIFT)


def g_mc_ids_used(group):
    """G_MC_IDS_USED: SHARED in bits 13:0, HEADROOM in bits 29:16, read with one wait state."""
    return G_MC_IDS_USED_BASE + 4 * group


def q_min(queue):
    return Q_MIN_BASE + 4 * queue


def q_alpha(queue):
    return Q_ALPHA_BASE + 4 * queue


def g_alpha(group):
    return G_ALPHA_BASE + 4 * group


def g_headroom(group):
    return G_HEADROOM_BASE + 4 * group


def g_xon_hyst(group):
    return G_XON_HYST_BASE + 4 * group


def ecn_kmin(queue):
    return ECN_BASE + ECN_STRIDE * queue


def ecn_kmax(queue):
    return ECN_BASE + ECN_STRIDE * queue + 4


def ecn_pmax(queue):
    return ECN_BASE + ECN_STRIDE * queue + 8


def ecn_slope(queue):
    return ECN_BASE + ECN_STRIDE * queue + 12


def ecn_ctrl(queue):
    return ECN_CTRL_BASE + 4 * queue


def lossless(port):
    return LOSSLESS_BASE + 4 * port


def pfc_quanta(port):
    return PFC_QUANTA_BASE + 4 * port


def pfc_refresh(port):
    return PFC_REFRESH_BASE + 4 * port


def strict_classes(port):
    return STRICT_CLASSES_BASE + 4 * port


def guar_period(port):
    return GUAR_PERIOD_BASE + 4 * port


def guar_bytes(queue):
    return GUAR_BYTES_BASE + 4 * queue


def age_limit(tc):
    return AGE_LIMIT_BASE + 4 * tc


def p_shape_rate(port):
    return P_SHAPE_BASE + SHAPE_STRIDE * port


def p_shape_burst(port):
    return P_SHAPE_BASE + SHAPE_STRIDE * port + 4


def q_shape_rate(queue):
    return Q_SHAPE_BASE + SHAPE_STRIDE * queue


def q_shape_burst(queue):
    return Q_SHAPE_BASE + SHAPE_STRIDE * queue + 4


@dataclass(frozen=True)
class Register:
    name: str
    addr: int
    access: str
    reset: int = None
    stats: bool = False
    shadowed: bool = False
    high: int = None


def register_list(num_cells=FULL_NUM_CELLS, lanes=1):
    """Every mapped register with its access type and reset value (None for a live value).

    high is the largest value a shadowed numeric register takes, None for a bit mask.
    """
    regs = [
        Register("MODE", MODE, "RW", 0 if lanes == 1 else 1),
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
    if lanes > 1:
        regs.append(Register("CNT_WRONG_LANE", counter(CNT_WRONG_LANE), "RO", 0))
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
    for queue in range(NUM_QUEUES):
        regs.append(Register(f"Q_WATERMARK{queue}", q_watermark(queue), "RO", 0, stats=True))
    for group in range(NUM_GROUPS):
        regs.append(Register(f"G_WATERMARK{group}", g_watermark(group), "RO", 0, stats=True))

    def shadow(name, addr, reset, high):
        regs.append(Register(name, addr, "RW", reset, shadowed=True, high=high))

    # Commit, pools and admission thresholds
    regs.append(Register("COMMIT", COMMIT, "WO", 0))
    shadow("EGRESS_POOL", EGRESS_POOL, num_cells, num_cells)
    shadow("INGRESS_POOL", INGRESS_POOL, reset_ingress_pool(num_cells, lanes), num_cells)
    regs.append(Register("EGRESS_USED", EGRESS_USED, "RO", 0))
    regs.append(Register("INGRESS_USED", INGRESS_USED, "RO", 0))
    for queue in range(NUM_QUEUES):
        shadow(f"Q_MIN{queue}", q_min(queue), 0, num_cells)
        shadow(f"Q_ALPHA{queue}", q_alpha(queue), ALPHA_NO_LIMIT, ALPHA_NO_LIMIT)
    for group in range(NUM_GROUPS):
        shadow(f"G_ALPHA{group}", g_alpha(group), ALPHA_NO_LIMIT, ALPHA_NO_LIMIT)
        shadow(f"G_HEADROOM{group}", g_headroom(group), 0, num_cells)
        shadow(f"G_XON_HYST{group}", g_xon_hyst(group), 0, num_cells)
    for queue in range(NUM_QUEUES):
        shadow(f"ECN_KMIN{queue}", ecn_kmin(queue), 0, num_cells)
        shadow(f"ECN_KMAX{queue}", ecn_kmax(queue), 0, num_cells)
        shadow(f"ECN_PMAX{queue}", ecn_pmax(queue), 0, 0xFFFF)
        shadow(f"ECN_SLOPE{queue}", ecn_slope(queue), 0, 0xFFFF)
        shadow(f"ECN_CTRL{queue}", ecn_ctrl(queue), 0, None)

    # PFC
    for port in range(NUM_PORTS):
        shadow(f"LOSSLESS{port}", lossless(port), 0, None)
        shadow(f"PFC_QUANTA{port}", pfc_quanta(port), RESET_PFC_QUANTA, 0xFFFF)
        shadow(f"PFC_REFRESH{port}", pfc_refresh(port), RESET_PFC_REFRESH, (1 << 24) - 1)
    regs.append(Register("PFC_XOFF_LO", PFC_XOFF_LO, "RO", 0))
    regs.append(Register("PFC_XOFF_HI", PFC_XOFF_HI, "RO", 0))

    # Scheduler tiers and aging
    for port in range(NUM_PORTS):
        shadow(f"STRICT_CLASSES{port}", strict_classes(port), 0, None)
        shadow(f"GUAR_PERIOD{port}", guar_period(port), RESET_GUAR_PERIOD, (1 << 24) - 1)
    for queue in range(NUM_QUEUES):
        shadow(f"GUAR_BYTES{queue}", guar_bytes(queue), 0, (1 << 24) - 1)
    shadow("AGE_TICK", AGE_TICK, RESET_AGE_TICK, 65535)
    for tc in range(NUM_CLASSES):
        shadow(f"AGE_LIMIT{tc}", age_limit(tc), 0, 32767)

    # Pause-storm watchdog and per-queue counters
    shadow("WD_TIMEOUT", WD_TIMEOUT, 0, WD_MAX)
    shadow("WD_RESTORE", WD_RESTORE, 0, WD_MAX)
    regs.append(Register("WD_STATUS_LO", WD_STATUS_LO, "RO", 0))
    regs.append(Register("WD_STATUS_HI", WD_STATUS_HI, "RO", 0))
    for queue in range(NUM_QUEUES):
        for index, name in enumerate(QUEUE_COUNTER_NAMES):
            low, high = queue_counter(queue, index)
            regs.append(Register(f"{name}{queue}_LO", low, "RO", 0))
            regs.append(Register(f"{name}{queue}_HI", high, "RO", 0))

    # Shapers
    for port in range(NUM_PORTS):
        shadow(f"P_SHAPE_RATE{port}", p_shape_rate(port), 0, (1 << 24) - 1)
        shadow(f"P_SHAPE_BURST{port}", p_shape_burst(port), RESET_SHAPE_BURST, (1 << 20) - 1)
    for queue in range(NUM_QUEUES):
        shadow(f"Q_SHAPE_RATE{queue}", q_shape_rate(queue), 0, (1 << 24) - 1)
        shadow(f"Q_SHAPE_BURST{queue}", q_shape_burst(queue), RESET_SHAPE_BURST, (1 << 20) - 1)
    return regs


def is_mapped(addr):
    return any(reg.addr == addr for reg in register_list())
