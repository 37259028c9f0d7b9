"""Reset, initialisation and the register map."""
import cocotb
from cocotb.triggers import FallingEdge

from ltm_env import regs
from ltm_env.counters import DirectReads
from ltm_env.env import LtmEnv
from ltm_env.model import ShadowRegisters
from ltm_env.params import MAX_QUANTUM, MIN_QUANTUM, NUM_GROUPS, NUM_QUEUES, Mode
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import Admission

UNMAPPED = [0x0001, 0x0002, 0x001C, 0x0028, 0x002C, 0x0038, 0x00FC, 0x0144, 0x01FC, 0x0220,
            0x02FC, 0x0340, 0x03FC, 0x0540, 0x05FC, 0x0704, 0x071C, 0x0740, 0x07FC, 0x0C68,
            0x0C6C, 0x0FFC, 0x1810, 0x1FFC, 0x201C, 0x20FC, 0x2D00, 0x2FFC, 0x3058, 0x305C,
            0x307C, 0x3FFC, 0x4058, 0x4FD8, 0x4FFC, 0x5000, 0x5FFC, 0x8000, 0xFFFC, 0x2002,
            0x0C61, 0x3002, 0x2C02, 0x4FD1]

# Replica ids of the build, by its cell count
NUM_REPLICAS = {16384: 8192, 2048: 1024}

# Shadowed registers at their bounds: (address, value); the register rules decide the outcome
SHADOW_BOUNDS = [
    (regs.EGRESS_POOL, 0), (regs.INGRESS_POOL, 1), (regs.q_min(5), 0x10000),
    (regs.q_alpha(7), 10), (regs.q_alpha(7), 11), (regs.q_alpha(7), 14), (regs.q_alpha(7), 15),
    (regs.q_alpha(7), 0x10F), (regs.g_alpha(63), 0), (regs.g_alpha(63), 16), (regs.g_xon_hyst(40), 36),
    (regs.ecn_pmax(9), 65535), (regs.ecn_pmax(9), 65536), (regs.ecn_slope(62), 65536),
    (regs.ecn_slope(62), 1), (regs.ecn_ctrl(3), 0xFF), (regs.lossless(6), 0x0F), (regs.lossless(6), 0x1F),
    (regs.lossless(6), 0xF0), (regs.lossless(6), 0xFF), (regs.lossless(6), 0x3F03),
    (regs.pfc_quanta(1), 65535), (regs.pfc_quanta(1), 65536), (regs.pfc_quanta(1), 0),
    (regs.pfc_refresh(2), 0), (regs.pfc_refresh(2), 1), (regs.pfc_refresh(2), (1 << 24) - 1),
    (regs.pfc_refresh(2), 1 << 24), (regs.strict_classes(4), 0x1A5), (regs.guar_period(7), 0),
    (regs.guar_period(7), (1 << 24) - 1), (regs.guar_bytes(63), 1 << 24), (regs.guar_bytes(63), 18_432),
    (regs.AGE_TICK, 63), (regs.AGE_TICK, 64), (regs.AGE_TICK, 65535), (regs.AGE_TICK, 65536),
    (regs.age_limit(7), 32767), (regs.age_limit(7), 32768), (regs.p_shape_rate(3), (1 << 24) - 1),
    (regs.p_shape_rate(3), 1 << 24), (regs.p_shape_burst(3), 0), (regs.p_shape_burst(3), (1 << 20) - 1),
    (regs.p_shape_burst(3), 1 << 20), (regs.q_shape_rate(60), 4_266_667), (regs.q_shape_burst(60), 1),
    (regs.WD_TIMEOUT, (1 << 24) - 1), (regs.WD_TIMEOUT, 1 << 24), (regs.WD_RESTORE, 0), (regs.WD_RESTORE, 1 << 24),
]


def expect(problems, what, seen, expected):
    if seen != expected:
        problems.append(f"{what}: read 0x{seen:x}, expected 0x{expected:x}")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_values_during_and_after_sweep(dut):
    env = LtmEnv(dut, seed=11)
    env.ingress.alloc_enabled = False
    await env.start()
    await env.reset()
    problems = []

    # APB works during the sweep
    status = await env.apb.read_ok(regs.STATUS)
    expect(problems, "STATUS during the sweep", status & regs.STATUS_INIT_DONE, 0)
    expect(problems, "MODE during the sweep", await env.apb.read_ok(regs.MODE), 0)
    await env.apb.write_ok(regs.INT_ENABLE, 0x7FF)
    expect(problems, "INT_ENABLE during the sweep", await env.apb.read_ok(regs.INT_ENABLE), 0x7FF)
    await env.apb.write_ok(regs.INT_ENABLE, 0)
    if env.init_done:
        problems.append("init_done already high a few cycles after reset")

    await env.wait_init()
    for reg in regs.register_list(env.num_cells):
        if reg.reset is None or reg.access == "WO":
            continue
        data, error = await env.apb.read(reg.addr)
        if error:
            problems.append(f"{reg.name} read answered with pslverr")
        else:
            expect(problems, f"{reg.name} after reset", data, reg.reset)
    status = await env.apb.read_ok(regs.STATUS)
    expect(problems, "STATUS after init", status, regs.STATUS_INIT_DONE)
    expect(problems, "FREE_CELLS after init", await env.apb.read_ok(regs.FREE_CELLS), env.num_cells)
    expect(problems, "PORT_DRAINED after init", await env.apb.read_ok(regs.PORT_DRAINED), 0xFF)
    if problems:
        raise ScoreboardError("\n  ".join(["register values:"] + problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def replica_ids_and_counter_window(dut):
    """The replica id registers after reset, and the wait states of every kind of read in
    them and at both ends of the per-queue counter window."""
    env = LtmEnv(dut, seed=14)
    await env.start_and_init()
    reads = DirectReads(env)
    replicas = NUM_REPLICAS[env.num_cells]
    problems = []

    async def read_check(addr, name, value, wait_states):
        result = await reads.transfer(addr)
        if result["error"]:
            problems.append(f"{name} read answered with pslverr")
            return
        expect(problems, f"{name} after reset", result["data"], value)
        if result["wait_states"] != wait_states:
            problems.append(f"{name} read took {result['wait_states']} wait states, expected {wait_states}")

    await read_check(regs.MC_ID_POOL, "MC_ID_POOL", replicas, 0)
    await read_check(regs.MC_IDS_USED, "MC_IDS_USED", 0, 0)
    for group in range(NUM_GROUPS):
        await read_check(regs.g_mc_ids(group), f"G_MC_IDS{group}", regs.g_mc_ids_value(replicas, 0), 0)
        await read_check(regs.g_mc_ids_used(group), f"G_MC_IDS_USED{group}", 0, 1)
    for queue, index in ((0, 0), (0, 3), (17, 7), (32, 0), (NUM_QUEUES - 1, len(regs.QUEUE_COUNTER_NAMES) - 1)):
        low, high = regs.queue_counter(queue, index)
        name = f"{regs.QUEUE_COUNTER_NAMES[index]}{queue}"
        await read_check(low, f"{name}_LO", 0, 3)
        await read_check(high, f"{name}_HI", 0, 0)
    if problems:
        raise ScoreboardError("\n  ".join(["replica id registers and counter window:"] + problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def access_rules(dut):
    env = LtmEnv(dut, seed=12)
    await env.start_and_init()
    apb = env.apb
    problems = []

    async def write_check(addr, data, refused, readback=None, name=""):
        before, _ = await apb.read(addr)
        error = await apb.write(addr, data)
        after, _ = await apb.read(addr)
        label = f"{name or hex(addr)} <= 0x{data:x}"
        if bool(error) != refused:
            problems.append(f"{label}: pslverr {error}, expected {int(refused)}")
        if refused and after != before:
            problems.append(f"{label}: refused write changed 0x{before:x} to 0x{after:x}")
        if not refused and readback is not None and after != readback:
            problems.append(f"{label}: read back 0x{after:x}, expected 0x{readback:x}")

    # Unmapped and reserved addresses
    for addr in UNMAPPED:
        _, error = await apb.read(addr)
        if not error:
            problems.append(f"read of unmapped 0x{addr:04x} without pslverr")
        if not await apb.write(addr, 0):
            problems.append(f"write to unmapped 0x{addr:04x} without pslverr")

    # Read-only registers refuse writes
    for addr, name in [(regs.PORT_DRAINED, "PORT_DRAINED"), (regs.STATUS, "STATUS"),
                       (regs.FREE_CELLS, "FREE_CELLS"), (regs.FLUSH_DONE_LO, "FLUSH_DONE_LO"),
                       (regs.counter(0), "CNT_ADMIT"), (regs.queue_stats(5)[2], "Q_SHARED_CELLS5"),
                       (regs.group_stats(9)[0], "G_RESV_CELLS9"), (regs.EGRESS_USED, "EGRESS_USED"),
                       (regs.INGRESS_USED, "INGRESS_USED"), (regs.PFC_XOFF_LO, "PFC_XOFF_LO"),
                       (regs.PFC_XOFF_HI, "PFC_XOFF_HI"), (regs.counter(regs.CNT_LOSSLESS_DROP), "CNT_LOSSLESS_DROP"),
                       (regs.counter(regs.CNT_AGED), "CNT_AGED"), (regs.counter(regs.CNT_WD_DROP), "CNT_WD_DROP"),
                       (regs.WD_STATUS_LO, "WD_STATUS_LO"), (regs.WD_STATUS_HI, "WD_STATUS_HI"),
                       (regs.queue_counter(7, 4)[0], "Q_DROP_BYTES7_LO"), (regs.q_watermark(5), "Q_WATERMARK5"),
                       (regs.g_watermark(9), "G_WATERMARK9"),
                       (regs.queue_counter(63, 10)[1], "Q_DROP_STORM63_HI"),
                       (regs.queue_counter(32, 0)[0], "Q_ENQ_PKTS32_LO"),
                       (regs.MC_IDS_USED, "MC_IDS_USED"), (regs.g_mc_ids_used(0), "G_MC_IDS_USED0"),
                       (regs.g_mc_ids_used(63), "G_MC_IDS_USED63")]:
        await write_check(addr, 0x1, True, name=name)

    # Byte strobes other than all four are refused
    error = await apb.write(regs.credit_depth(2), 7, strb=0b0001)
    if not error:
        problems.append("CREDIT_DEPTH2 write with pstrb 0001 without pslverr")
    expect(problems, "CREDIT_DEPTH2 after a partial write", await apb.read_ok(regs.credit_depth(2)), 16)

    # Ranges
    await write_check(regs.MODE, 3, True, name="MODE")
    await write_check(regs.MODE, 0x100, True, name="MODE")
    await write_check(regs.credit_depth(0), 0, True, name="CREDIT_DEPTH0")
    await write_check(regs.credit_depth(0), 256, True, name="CREDIT_DEPTH0")
    await write_check(regs.credit_depth(0), 255, False, 255, name="CREDIT_DEPTH0")
    await write_check(regs.credit_depth(0), 1, False, 1, name="CREDIT_DEPTH0")
    await write_check(regs.credit_depth(0), 16, False, 16, name="CREDIT_DEPTH0")
    await write_check(regs.dwrr_weight(63), 0, True, name="DWRR_WEIGHT63")
    await write_check(regs.dwrr_weight(63), 129, True, name="DWRR_WEIGHT63")
    await write_check(regs.dwrr_weight(63), 128, False, 128, name="DWRR_WEIGHT63")
    await write_check(regs.dwrr_weight(63), 1, False, 1, name="DWRR_WEIGHT63")
    await write_check(regs.DWRR_QUANTUM, MIN_QUANTUM - 1, True, name="DWRR_QUANTUM")
    await write_check(regs.DWRR_QUANTUM, MAX_QUANTUM + 1, True, name="DWRR_QUANTUM")
    await write_check(regs.DWRR_QUANTUM, MAX_QUANTUM, False, MAX_QUANTUM, name="DWRR_QUANTUM")
    await write_check(regs.DWRR_QUANTUM, MIN_QUANTUM, False, MIN_QUANTUM, name="DWRR_QUANTUM")
    await write_check(regs.INT_ENABLE, 0xFFFFE000 | 0x1955, False, 0x1955, name="INT_ENABLE")
    await write_check(regs.INT_ENABLE, 0, False, 0, name="INT_ENABLE")

    # Shadowed registers: range rules, and reads return the shadow copy
    shadow = ShadowRegisters(env.num_cells)
    await write_check(regs.EGRESS_POOL, env.num_cells + 1, True, name="EGRESS_POOL")
    await write_check(regs.EGRESS_POOL, env.num_cells, False, env.num_cells, name="EGRESS_POOL")
    await write_check(regs.g_headroom(0), env.num_cells + 1, True, name="G_HEADROOM0")
    await write_check(regs.ecn_kmax(33), env.num_cells, False, env.num_cells, name="ECN_KMAX33")
    for addr, value in SHADOW_BOUNDS:
        stored = shadow.stored(addr, value)
        await write_check(addr, value, stored is None, stored)

    # Replica id settings: each field 0 to NUM_REPLICAS, no other bit
    replicas = NUM_REPLICAS[env.num_cells]
    await write_check(regs.MC_ID_POOL, replicas + 1, True, name="MC_ID_POOL")
    await write_check(regs.MC_ID_POOL, 1 << 14, True, name="MC_ID_POOL")
    await write_check(regs.MC_ID_POOL, 0, False, 0, name="MC_ID_POOL")
    await write_check(regs.MC_ID_POOL, replicas, False, replicas, name="MC_ID_POOL")
    for group in (0, 37, 63):
        name = f"G_MC_IDS{group}"
        addr = regs.g_mc_ids(group)
        await write_check(addr, regs.g_mc_ids_value(replicas + 1, 0), True, name=name)
        await write_check(addr, regs.g_mc_ids_value(0, replicas + 1), True, name=name)
        await write_check(addr, regs.g_mc_ids_value(5, 0) | 1 << 14, True, name=name)
        await write_check(addr, regs.g_mc_ids_value(5, 7) | 1 << 31, True, name=name)
        await write_check(addr, regs.g_mc_ids_value(0, replicas), False, regs.g_mc_ids_value(0, replicas), name=name)
        await write_check(addr, regs.g_mc_ids_value(replicas, 0), False, regs.g_mc_ids_value(replicas, 0), name=name)
    error = await apb.write(regs.g_alpha(1), 3, strb=0b0111)
    if not error:
        problems.append("G_ALPHA1 write with pstrb 0111 without pslverr")
    expect(problems, "G_ALPHA1 after a partial write", await apb.read_ok(regs.g_alpha(1)), 15)
    for value in (0, 2):
        if await apb.write(regs.COMMIT, value):
            problems.append(f"COMMIT <= {value} answered with pslverr")
    data, error = await apb.read(regs.COMMIT)
    if error or data:
        problems.append(f"COMMIT read gave 0x{data:x} pslverr {error}, expected 0 without error")

    # Flush command: range, write-only reads as zero, an empty queue flush completes
    if await apb.write(regs.QUEUE_FLUSH, 64) == 0:
        problems.append("QUEUE_FLUSH <= 64 without pslverr")
    data, error = await apb.read(regs.QUEUE_FLUSH)
    if error or data:
        problems.append(f"QUEUE_FLUSH read gave 0x{data:x} pslverr {error}, expected 0 without error")
    await apb.write_ok(regs.QUEUE_FLUSH, 37)
    await env.cycles(64)
    expect(problems, "FLUSH_DONE_HI after flushing empty queue 37",
           await apb.read_ok(regs.FLUSH_DONE_HI), 0xFFFFFFFF)

    # Mode and port enable while every port is drained
    for mode in (Mode.M4X50G, Mode.M8X25G, Mode.M8X25G, Mode.M2X100G):
        await write_check(regs.MODE, int(mode), False, int(mode), name="MODE")
    await write_check(regs.PORT_ENABLE, 0x1FF, False, 0xFF, name="PORT_ENABLE")
    await write_check(regs.PORT_ENABLE, 0x00, False, 0x00, name="PORT_ENABLE")

    if problems:
        raise ScoreboardError("\n  ".join(["access rules:"] + problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pulses_before_init_are_counted(dut):
    """Releases and credits in the sweep, from the first cycle after reset, are ignored and
    counted (DR-8), and a credit with nothing outstanding sets CREDIT_OVER."""
    env = LtmEnv(dut, seed=13)
    Admission(env)
    await env.start()
    await env.reset(first_cycle=lambda: env.egress.force(credit_mask=0xFF, release=(5, 0x7FF)))
    rng = env.rng

    # Random pulses through the sweep
    for _ in range(200):
        env.egress.force(credit_mask=rng.getrandbits(8) if rng.random() < 0.3 else 0,
                         release=(rng.randrange(env.num_cells), rng.getrandbits(11))
                         if rng.random() < 0.3 else None)
        await FallingEdge(dut.clk)
    await env.wait_init()
    await env.cycles(4)

    # A credit with nothing outstanding, after init
    env.egress.force(credit_mask=0b100)
    await env.cycles(4)
    env.model.set_status("CREDIT_OVER")
    await env.quiet(queues=[], groups="all")

    # Clear the sticky bits and raise irq from one of them
    await env.apb.write_ok(regs.INT_STATUS, 0x7FF)
    env.model.clear_status(0x7FF)
    env.egress.force(credit_mask=0b1)
    await env.cycles(4)
    env.model.set_status("CREDIT_OVER")
    await env.apb.write_ok(regs.INT_ENABLE, 1 << 8)
    env.int_enable = 1 << 8
    await env.cycles(4)
    await env.quiet(queues=[], groups=[])
