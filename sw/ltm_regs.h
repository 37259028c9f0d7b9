/* Ludza-TM register offsets and fields, relative to the block base */
#ifndef LTM_REGS_H
#define LTM_REGS_H

/* Global control and status */
#define LTM_MODE                  0x0000u
#define LTM_MODE_MASK             0x3u
#define LTM_MODE_SHIFT            0
#define LTM_MODE_2X100G           0u
#define LTM_MODE_4X50G            1u
#define LTM_MODE_8X25G            2u
/* The two-lane build (400G port group) keeps the codes at twice the port speed and refuses 0 */
#define LTM_MODE_4X100G           1u
#define LTM_MODE_8X50G            2u
#define LTM_MODE_RESET_TWO_LANE   LTM_MODE_4X100G

#define LTM_PORT_ENABLE           0x0004u
#define LTM_PORT_DRAINED          0x0008u
#define LTM_PORT_MASK             0xffu
#define LTM_PORT_BIT(p)           (1u << (p))

#define LTM_DWRR_QUANTUM          0x000cu
#define LTM_DWRR_QUANTUM_MASK     0xfffffu
#define LTM_DWRR_QUANTUM_MIN      18432u
#define LTM_DWRR_QUANTUM_RESET    18432u

#define LTM_QUEUE_FLUSH           0x0010u
#define LTM_QUEUE_FLUSH_MASK      0x3fu
#define LTM_FLUSH_DONE_LO         0x0014u
#define LTM_FLUSH_DONE_HI         0x0018u
#define LTM_FLUSH_DONE(q)         (LTM_FLUSH_DONE_LO + 4u * ((q) >> 5))
#define LTM_FLUSH_DONE_BIT(q)     (1u << ((q) & 31u))

#define LTM_STATUS                0x0020u
#define LTM_STATUS_INIT_DONE      (1u << 0)
#define LTM_STATUS_POOL_EMPTY     (1u << 1)

#define LTM_FREE_CELLS            0x0024u
#define LTM_FREE_CELLS_MASK       0x7fffu

/* Sticky status, write one to clear, and its interrupt enables */
#define LTM_INT_STATUS            0x0030u
#define LTM_INT_ENABLE            0x0034u
#define LTM_INT_POOL_EXHAUSTED    (1u << 0)
#define LTM_INT_NO_SOP            (1u << 1)
#define LTM_INT_SOP_INSIDE        (1u << 2)
#define LTM_INT_CELL_COUNT        (1u << 3)
#define LTM_INT_BAD_LEN           (1u << 4)
#define LTM_INT_EMPTY_MASK        (1u << 5)
#define LTM_INT_PORT_DOWN         (1u << 6)
#define LTM_INT_MCAST             (1u << 7)
#define LTM_INT_CREDIT_OVER       (1u << 8)
#define LTM_INT_REL_EARLY         (1u << 9)
#define LTM_INT_CREDIT_EARLY      (1u << 10)
#define LTM_INT_LOSSLESS_DROP     (1u << 11)
#define LTM_INT_STORM             (1u << 12)
#define LTM_INT_MASK              0x1fffu
/* Two-lane build only: a packet on the lane its ingress port is not bound to */
#define LTM_INT_WRONG_LANE        (1u << 13)
#define LTM_INT_MASK_TWO_LANE     0x3fffu

/* Event counters, 32 bits, saturating */
#define LTM_CNT(i)                (0x0100u + 4u * (i))
#define LTM_CNT_ADMIT             0x0100u
#define LTM_CNT_NO_SOP            0x0104u
#define LTM_CNT_SOP_INSIDE        0x0108u
#define LTM_CNT_CELL_COUNT        0x010cu
#define LTM_CNT_BAD_LEN           0x0110u
#define LTM_CNT_EMPTY_MASK        0x0114u
#define LTM_CNT_PORT_DOWN         0x0118u
#define LTM_CNT_DISCARD           0x011cu
#define LTM_CNT_MCAST             0x0120u
#define LTM_CNT_THRESHOLD         0x0124u
#define LTM_CNT_REL_EARLY         0x0128u
#define LTM_CNT_CREDIT_EARLY      0x012cu
#define LTM_CNT_LOSSLESS_DROP     0x0130u
#define LTM_CNT_ECN_MARK          0x0134u
#define LTM_CNT_ECN_DROP          0x0138u
#define LTM_CNT_AGED              0x013cu
#define LTM_CNT_WD_DROP           0x0140u
#define LTM_NUM_CNT               17u
/* Two-lane build only, unmapped in the one-lane build */
#define LTM_CNT_WRONG_LANE        0x0144u
#define LTM_NUM_CNT_TWO_LANE      18u

/* Port settings */
#define LTM_CREDIT_DEPTH(p)       (0x0200u + 4u * (p))
#define LTM_CREDIT_DEPTH_MASK     0xffu
#define LTM_CREDIT_DEPTH_RESET    16u

/* Port shapers (shadowed), rate in 2^-16 bytes per cycle, 0 leaves the port unshaped */
#define LTM_P_SHAPE_RATE(p)       (0x0300u + 8u * (p))
#define LTM_P_SHAPE_BURST(p)      (0x0304u + 8u * (p))
#define LTM_SHAPE_RATE_MASK       0xffffffu
#define LTM_SHAPE_RATE_FRAC_BITS  16
#define LTM_SHAPE_BURST_MASK      0xfffffu
#define LTM_SHAPE_BURST_MIN       1u
#define LTM_SHAPE_BURST_RESET     18432u

/* Queue DWRR weights, the field holds the weight itself */
#define LTM_DWRR_WEIGHT(q)        (0x0400u + 4u * (q))
#define LTM_DWRR_WEIGHT_MASK      0xffu
#define LTM_DWRR_WEIGHT_MIN       1u
#define LTM_DWRR_WEIGHT_MAX       128u

/* Scheduler tiers and aging (shadowed) */
#define LTM_STRICT_CLASSES(p)     (0x0500u + 4u * (p))
#define LTM_STRICT_CLASSES_MASK   0xffu
#define LTM_CLASS_BIT(c)          (1u << (c))
#define LTM_GUAR_PERIOD(p)        (0x0520u + 4u * (p))
#define LTM_GUAR_PERIOD_MASK      0xffffffu
#define LTM_GUAR_PERIOD_MIN       1u
#define LTM_GUAR_PERIOD_RESET     65536u
#define LTM_GUAR_BYTES(q)         (0x0600u + 4u * (q))
#define LTM_GUAR_BYTES_MASK       0xffffffu
#define LTM_AGE_TICK              0x0700u
#define LTM_AGE_TICK_MASK         0xffffu
#define LTM_AGE_TICK_MIN          64u
#define LTM_AGE_TICK_RESET        384u
#define LTM_AGE_LIMIT(c)          (0x0720u + 4u * (c))
#define LTM_AGE_LIMIT_MASK        0x7fffu

/* Queue shapers (shadowed), same fields as the port shapers */
#define LTM_Q_SHAPE_RATE(q)       (0x0800u + 8u * (q))
#define LTM_Q_SHAPE_BURST(q)      (0x0804u + 8u * (q))

/* PFC settings (shadowed) and XOFF state, group = port * 8 + priority */
#define LTM_LOSSLESS(p)           (0x0c00u + 4u * (p))
#define LTM_LOSSLESS_MASK         0xffu
#define LTM_LOSSLESS_MAX_PRIS     4u
#define LTM_PRI_BIT(i)            (1u << (i))
#define LTM_PFC_QUANTA(p)         (0x0c20u + 4u * (p))
#define LTM_PFC_QUANTA_MASK       0xffffu
#define LTM_PFC_QUANTA_RESET      0xffffu
#define LTM_PFC_REFRESH(p)        (0x0c40u + 4u * (p))
#define LTM_PFC_REFRESH_MASK      0xffffffu
#define LTM_PFC_REFRESH_MIN       1u
#define LTM_PFC_REFRESH_RESET     65536u
#define LTM_PFC_XOFF_LO           0x0c60u
#define LTM_PFC_XOFF_HI           0x0c64u
#define LTM_PFC_XOFF(g)           (LTM_PFC_XOFF_LO + 4u * ((g) >> 5))
#define LTM_PFC_XOFF_BIT(g)       (1u << ((g) & 31u))

/* Queue statistics, queue = port * 8 + class */
#define LTM_Q_STAT(q)             (0x1000u + 16u * (q))
#define LTM_Q_PACKETS(q)          (LTM_Q_STAT(q) + 0x0u)
#define LTM_Q_RESV_CELLS(q)       (LTM_Q_STAT(q) + 0x4u)
#define LTM_Q_SHARED_CELLS(q)     (LTM_Q_STAT(q) + 0x8u)

/* Priority group statistics, group = ingress port * 8 + priority */
#define LTM_G_STAT(g)             (0x1400u + 16u * (g))
#define LTM_G_RESV_CELLS(g)       (LTM_G_STAT(g) + 0x0u)
#define LTM_G_SHARED_CELLS(g)     (LTM_G_STAT(g) + 0x4u)
#define LTM_G_HEADROOM_CELLS(g)   (LTM_G_STAT(g) + 0x8u)
#define LTM_STAT_MASK             0x7fffu

/* Pause-storm watchdog, times in cycles (shadowed), storm bit = port * 8 + class */
#define LTM_WD_TIMEOUT            0x1800u
#define LTM_WD_STATUS_LO          0x1804u
#define LTM_WD_STATUS_HI          0x1808u
#define LTM_WD_RESTORE            0x180cu
#define LTM_WD_TIME_MASK          0xffffffu
#define LTM_WD_STATUS(q)          (LTM_WD_STATUS_LO + 4u * ((q) >> 5))
#define LTM_WD_STATUS_BIT(q)      (1u << ((q) & 31u))

/* Commit of every shadowed setting */
#define LTM_COMMIT                0x2000u
#define LTM_COMMIT_APPLY          (1u << 0)

/* Shared pools and their use, in cells (use masks are 0xfffu in the reduced build) */
#define LTM_EGRESS_POOL           0x2004u
#define LTM_INGRESS_POOL          0x2008u
#define LTM_EGRESS_USED           0x200cu
#define LTM_INGRESS_USED          0x2010u
#define LTM_CELLS_MASK            0x7fffu

/* Replica ids, counts from 0 to LTM_NUM_REPLICAS (1024 in the reduced build). The pool and
   the group fields are shadowed. A group's use is read like a statistic, with one wait
   state. */
#define LTM_NUM_REPLICAS                 8192u
#define LTM_MC_ID_POOL                   0x2014u
#define LTM_MC_IDS_USED                  0x2018u
#define LTM_IDS_MASK                     0x3fffu
#define LTM_G_MC_IDS(g)                  (0x2b00u + 4u * (g))
#define LTM_G_MC_IDS_LIMIT_MASK          0x00003fffu
#define LTM_G_MC_IDS_LIMIT_SHIFT         0
#define LTM_G_MC_IDS_HEADROOM_MASK       0x3fff0000u
#define LTM_G_MC_IDS_HEADROOM_SHIFT      16
#define LTM_G_MC_IDS_USED(g)             (0x2c00u + 4u * (g))
#define LTM_G_MC_IDS_USED_SHARED_MASK    0x00003fffu
#define LTM_G_MC_IDS_USED_SHARED_SHIFT   0
#define LTM_G_MC_IDS_USED_HEADROOM_MASK  0x3fff0000u
#define LTM_G_MC_IDS_USED_HEADROOM_SHIFT 16

/* Admission thresholds (shadowed), limits in cells up to the cell count */
#define LTM_Q_MIN(q)              (0x2100u + 4u * (q))
#define LTM_Q_ALPHA(q)            (0x2200u + 4u * (q))
#define LTM_G_ALPHA(g)            (0x2300u + 4u * (g))
#define LTM_G_HEADROOM(g)         (0x2400u + 4u * (g))
#define LTM_G_XON_HYST(g)         (0x2500u + 4u * (g))
#define LTM_ALPHA_MASK            0xfu
#define LTM_ALPHA_MAX             10u
#define LTM_ALPHA_NONE            15u

/* ECN ramps (shadowed), probabilities in 1/65536 */
#define LTM_ECN_SLOT(q)           (0x2600u + 16u * (q))
#define LTM_ECN_KMIN(q)           (LTM_ECN_SLOT(q) + 0x0u)
#define LTM_ECN_KMAX(q)           (LTM_ECN_SLOT(q) + 0x4u)
#define LTM_ECN_PMAX(q)           (LTM_ECN_SLOT(q) + 0x8u)
#define LTM_ECN_SLOPE(q)          (LTM_ECN_SLOT(q) + 0xcu)
#define LTM_ECN_PROB_MASK         0xffffu
#define LTM_ECN_CTRL(q)           (0x2a00u + 4u * (q))
#define LTM_ECN_CTRL_ENABLE       (1u << 0)
#define LTM_ECN_CTRL_DROP         (1u << 1)
#define LTM_ECN_CTRL_MASK         0x3u

/* Per-queue counters of 48 bits, eleven in a 128-byte slot per queue. A low-word read
   latches the high half, which the next read of any high word returns. */
#define LTM_QCNT_BASE             0x3000u
#define LTM_QCNT_STRIDE           128u
#define LTM_QCNT_END              0x5000u
#define LTM_QCNT_SLOT(q)          (LTM_QCNT_BASE + LTM_QCNT_STRIDE * (q))
#define LTM_QCNT_KIND_STRIDE      8u
#define LTM_QCNT(q, k)            (LTM_QCNT_SLOT(q) + LTM_QCNT_KIND_STRIDE * (k))
#define LTM_QCNT_ENQ_PKTS         0u
#define LTM_QCNT_ENQ_BYTES        1u
#define LTM_QCNT_MARK_PKTS        2u
#define LTM_QCNT_MARK_BYTES       3u
#define LTM_QCNT_DROP_BYTES       4u
#define LTM_QCNT_DROP_THRESHOLD   5u
#define LTM_QCNT_DROP_LOSSLESS    6u
#define LTM_QCNT_DROP_STREAM      7u
#define LTM_QCNT_DROP_PORT_DOWN   8u
#define LTM_QCNT_DROP_AGED        9u
#define LTM_QCNT_DROP_STORM       10u
#define LTM_NUM_QCNT              11u
#define LTM_Q_ENQ_PKTS(q)         LTM_QCNT(q, LTM_QCNT_ENQ_PKTS)
#define LTM_Q_ENQ_BYTES(q)        LTM_QCNT(q, LTM_QCNT_ENQ_BYTES)
#define LTM_Q_MARK_PKTS(q)        LTM_QCNT(q, LTM_QCNT_MARK_PKTS)
#define LTM_Q_MARK_BYTES(q)       LTM_QCNT(q, LTM_QCNT_MARK_BYTES)
#define LTM_Q_DROP_BYTES(q)       LTM_QCNT(q, LTM_QCNT_DROP_BYTES)
#define LTM_Q_DROP_THRESHOLD(q)   LTM_QCNT(q, LTM_QCNT_DROP_THRESHOLD)
#define LTM_Q_DROP_LOSSLESS(q)    LTM_QCNT(q, LTM_QCNT_DROP_LOSSLESS)
#define LTM_Q_DROP_STREAM(q)      LTM_QCNT(q, LTM_QCNT_DROP_STREAM)
#define LTM_Q_DROP_PORT_DOWN(q)   LTM_QCNT(q, LTM_QCNT_DROP_PORT_DOWN)
#define LTM_Q_DROP_AGED(q)        LTM_QCNT(q, LTM_QCNT_DROP_AGED)
#define LTM_Q_DROP_STORM(q)       LTM_QCNT(q, LTM_QCNT_DROP_STORM)
#define LTM_QCNT_LO               0x0u
#define LTM_QCNT_HI               0x4u
#define LTM_QCNT_HI_MASK          0xffffu
#define LTM_QCNT_BITS             48

#define LTM_NUM_PORTS             8u
#define LTM_NUM_QUEUES            64u
#define LTM_NUM_GROUPS            64u
#define LTM_NUM_CLASSES           8u

#endif
