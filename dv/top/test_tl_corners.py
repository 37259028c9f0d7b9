"""The five corner cases of the requirements on the two-lane build, with both lanes appending."""
import cocotb

from ltm_env import regs
from ltm_env.counters import QueueCounters, wd_bit
from ltm_env.egress import FRAME_OVERHEAD_BYTES
from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks, DirectApb
from ltm_env.maintenance import FreedEarly, free_queue, poll, wait_drained
from ltm_env.model import LOSSLESS_DROP, STATUS_BIT
from ltm_env.multicast import APPEND_LATENCY, Saturating, start_multicast
from ltm_env.params import MAX_PKT_BYTES, Event, Mode, cells_of_len, group_of, queue_of
from ltm_env.pfc import CLOCK_HZ, PfcMonitor
from ltm_env.pins import read
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.thresholds import bring_up, fail_if, hold_classes
from ltm_env.traffic import PacketFactory

# Breakout codes keep their values: 1 is 4x100G and 2 is 8x50G in the two-lane build
MODE_4X100G = Mode(1)
MODE_8X50G = Mode(2)
PORT_GBPS = {MODE_4X100G: 100, MODE_8X50G: 50}

# Bound of the interface document for an XOFF change without an arrival
XON_CYCLES = 72
APB_MARGIN = 8
# Pause storm: irq within WD_TIMEOUT plus this many cycles of the queue holding a paused packet
WD_LATENCY = 16
RATE_KEPT = 0.98
# Pointer exhaustion: STATUS must show POOL_EMPTY within this many cycles of polling
POOL_EMPTY_LIMIT = 2_000
LOSSY_LOAD = 0.9


def line_cells_per_cycle(mode, length, load=1.0):
    """Cells per cycle of one port at a part of its line rate, frames of one length."""
    port_bytes = PORT_GBPS[mode] * 1e9 / 8 / CLOCK_HZ
    return load * port_bytes / (length + FRAME_OVERHEAD_BYTES) * cells_of_len(length)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def rewrite_above_new_xoff_level(dut):
    """4x100G: a lossless group of lane 1 sits above the XOFF level its new alpha gives, while
    lane 0 appends to the same queue. The commit alone raises XOFF within 72 cycles."""
    env = LtmEnv(dut, seed=901)
    admission = await bring_up(env, MODE_4X100G, hold=[0])
    hooks = CycleHooks(env)
    direct = DirectApb(env, hooks)
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    src_port, pri = 1, 6
    group = group_of(src_port, pri)
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.INGRESS_POOL, 1000),
                           (regs.g_alpha(group), 7), (regs.g_xon_hyst(group), 10)])
    for _ in range(5):
        env.ingress.send(factory.packet(10 * 256, port=0, tc=6, src_port=src_port, pri=pri))
        env.ingress.send(factory.packet(2 * 256, port=0, tc=6, src_port=2, pri=pri))
    await admission.quiet(drain=False, queues="all", groups="all")
    if monitor.xoff:
        raise ScoreboardError(f"pfc_xoff 0x{monitor.xoff:x} before the rewrite, group {group} holds 50 cells")
    await admission.write(regs.g_alpha(group), 2)
    await env.cycles(4)
    direct.start(regs.COMMIT, 1)
    await env.wait_until(lambda: direct.result is not None, 32, "commit")
    access = direct.result["end"] - 1
    admission.model.commit()
    monitor.commit_seen(access)
    rise = await monitor.wait_level(group, 1, access, XON_CYCLES + 8, "XOFF after the commit")
    if rise is None or rise - access > XON_CYCLES:
        raise ScoreboardError(f"group {group} with 50 shared cells and a new limit of {env.model.group_limit(group)} "
                              f"not in XOFF within {XON_CYCLES} cycles of the commit")
    hold_classes(env, [0], on=False)
    await admission.quiet(queues="all", groups="all")
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def pointer_exhaustion_with_headroom(dut):
    """8x50G: every pointer in use while a lossless group of lane 1 holds headroom, lossy
    jumbos arriving on both lanes. alloc_valid falls on both streams, no lossless packet is
    dropped and traffic recovers once the held ports drain."""
    env = LtmEnv(dut, seed=902, max_cycles=300_000)
    admission = await bring_up(env, MODE_8X50G, hold=[0, 1])
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    src_port, pri = 3, 3
    group = group_of(src_port, pri)
    # The partition is over-committed on purpose, so the buffer runs dry
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.g_alpha(group), 0),
                           (regs.g_headroom(group), 400), (regs.INGRESS_POOL, env.num_cells)])
    for _ in range(5):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=0, tc=3, src_port=src_port, pri=pri))
    await admission.quiet(drain=False, queues="all", groups=[group])
    if env.model.group_counts(group)[2] == 0:
        raise ScoreboardError(f"setup: no headroom in use, group counts {env.model.group_counts(group)}")

    # Lossy jumbos stop at the egress pool, which on the reduced build leaves exactly the 32
    # addresses the ingress side holds. Four lossless jumbos, which skip that check, are spread
    # over the fill, so there the last one takes the last addresses.
    env.ingress.stats.clear()
    jumbos = env.num_cells // 36 + 8
    lossless_every = min(100, jumbos // 4)
    for index in range(jumbos):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=1, tc=index % 8, src_port=index % 6, pri=0))
        if index % lossless_every == lossless_every - 1:
            env.ingress.send(factory.packet(MAX_PKT_BYTES, port=0, tc=3, src_port=src_port, pri=pri))
    await env.wait_until(lambda: env.ingress.stats.alloc_idle > 200, 60_000, "pointer exhaustion")
    env.model.set_status("POOL_EXHAUSTED")
    # Cells freed by drops are offered again for a cycle or two, and POOL_EMPTY is a level,
    # so a single read can miss it. We poll it and check the sticky bit as well.
    await poll(env, lambda: env.apb.read_ok(regs.STATUS), lambda status: status & regs.STATUS_POOL_EMPTY,
               POOL_EMPTY_LIMIT, "STATUS POOL_EMPTY while alloc_valid stays low", gap=1)
    sticky = await env.apb.read_ok(regs.INT_STATUS)
    if not sticky >> STATUS_BIT["POOL_EXHAUSTED"] & 1:
        raise ScoreboardError(f"INT_STATUS 0x{sticky:x} without POOL_EXHAUSTED after pointer exhaustion")
    hold_classes(env, [0, 1], on=False)
    await admission.quiet(queues="all", groups="all", limit=150_000)
    dropped = await admission.counter(regs.CNT_LOSSLESS_DROP)
    if dropped or env.model.events[LOSSLESS_DROP]:
        raise ScoreboardError(f"{dropped} lossless drops counted around pointer exhaustion")
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def alpha_changed_with_pool_full(dut):
    """4x100G: the ingress shared pool filled from both lanes, then alpha rewritten. Decisions
    follow the new codes and the lossless group of lane 1 goes to XOFF without an arrival."""
    env = LtmEnv(dut, seed=903)
    admission = await bring_up(env, MODE_4X100G, hold=[0, 1])
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    lossless_group, lossy_group = group_of(1, 1), group_of(2, 2)
    await admission.apply([(regs.INGRESS_POOL, 280), (regs.lossless(1), 1 << 1),
                           (regs.g_headroom(lossless_group), 72)])
    env.ingress.send(factory.packet(20 * 256, port=0, tc=1, src_port=1, pri=1))
    for index in range(8):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=1, tc=0, src_port=4 * (index % 2), pri=0))
    env.ingress.send(factory.packet(8 * 256, port=1, tc=0, src_port=5, pri=0))
    await admission.quiet(drain=False, queues="all", groups="all")
    if env.model.pool_free()[1] != 0 or monitor.xoff:
        raise ScoreboardError(f"setup: {env.model.pool_free()[1]} cells free, pfc_xoff 0x{monitor.xoff:x}")

    await admission.apply([(regs.g_alpha(lossless_group), 10), (regs.g_alpha(lossy_group), 10)])
    commit = env.cycle
    monitor.commit_seen(commit)
    rise = await monitor.wait_level(lossless_group, 1, commit - 4, XON_CYCLES + 8, "XOFF after alpha")
    if rise is None or rise - commit > XON_CYCLES:
        raise ScoreboardError(f"group {lossless_group} with 20 shared cells and a limit of 0 not in XOFF within "
                              f"{XON_CYCLES} cycles of the commit")
    threshold_before = env.model.events[Event.THRESHOLD]
    env.ingress.send(factory.packet(256, port=1, tc=2, src_port=2, pri=2))
    env.ingress.send(factory.packet(2 * 256, port=0, tc=1, src_port=1, pri=1))
    await admission.quiet(drain=False, queues="all", groups="all")
    if env.model.events[Event.THRESHOLD] != threshold_before + 1:
        raise ScoreboardError("model: the lossy packet under the new alpha with the pool full was not dropped")

    await admission.apply([(regs.g_headroom(lossless_group), 1)])
    env.ingress.send(factory.packet(256, port=0, tc=1, src_port=1, pri=1))
    await admission.quiet(drain=False, queues="all", groups="all")
    if env.model.events[LOSSLESS_DROP] != 1:
        raise ScoreboardError(f"model: {env.model.events[LOSSLESS_DROP]} lossless drops with headroom 2 of 1 used")
    await admission.apply([(regs.INGRESS_POOL, env.num_cells // 2), (regs.g_alpha(lossy_group), 7),
                           (regs.g_headroom(lossless_group), 72)])
    hold_classes(env, [0, 1], on=False)
    await admission.quiet(queues="all", groups="all", limit=40_000)
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def last_port_down_mid_replication(dut):
    """4x100G: single-cell unicast on both lanes to ports 0 to 2 every cycle keeps the
    replicators short of spare cycles, and the last port (3, in half 1) of a multicast packet
    to all four goes down meanwhile. It does not read as drained while its replica waits, the
    replica is freed inside once appended, and every cell is freed once."""
    env, multicast = await start_multicast(dut, 904, MODE_4X100G)
    model = env.model
    factory = PacketFactory()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    saturating = Saturating(factory, range(3), lanes=env.lanes)
    env.ingress.stats.clear()
    env.ingress.source = saturating
    await env.cycles(200)
    saturating.front.append(factory.packet(300, port_mask=0x0F, tc=2, src_port=1, pri=1))
    await env.wait_until(lambda: any(packet.eop_cycle is not None for packet in model.mcast.values()),
                         200, "multicast packet received")
    packet = sorted(model.mcast.values(), key=lambda item: item.pid)[0]
    await env.cycles(16)
    await env.set_port_enable(0x07)
    spare = model.spare_cycles(packet.eop_cycle + APPEND_LATENCY, env.cycle + APB_MARGIN, lane=packet.lane)
    checked = False
    if spare < packet.rcount:
        drained = await env.apb.read_ok(regs.PORT_DRAINED)
        if drained & 0x08:
            raise ScoreboardError(f"PORT_DRAINED 0x{drained:02x} while port 3's replica waits ({spare} spare cycles)")
        checked = True
    if env.ingress.stats.ready_low:
        raise ScoreboardError(f"enq_ready low in {env.ingress.stats.ready_low} cycles of single-cell unicast")
    saturating.running = False
    await wait_drained(env, 0x08, 20_000)
    await env.finish_flushes(ports=[3])
    await multicast.quiet()
    if packet.pid in model.mcast:
        raise ScoreboardError(f"multicast packet {packet.serial} still holds cells: releases {packet.releases}")
    env.log.info("PORT_DRAINED %s while the replica waited", "checked" if checked else "not checked, spare cycles came")
    await env.set_port_enable(0x0F)
    env.ingress.send(factory.packet(2000, port_mask=0x0F, tc=2, src_port=0, pri=1))
    env.ingress.send(factory.packet(2000, port_mask=0x0F, tc=2, src_port=3, pri=1))
    await multicast.quiet()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def pause_storm_beside_line_rate_lossy(dut):
    """8x50G: a pause storm on a lossless class of port 2 (half 0) beside lossy traffic at 90%
    of line rate on the same port from lane 1, with lane 0 loading port 5 (half 1). The
    watchdog fires within WD_TIMEOUT plus 16 cycles, flushes the queue, drops its arrivals,
    and the lossy class keeps its rate."""
    mode = MODE_8X50G
    env = LtmEnv(dut, seed=905, max_cycles=200_000)
    admission = await bring_up(env, mode)
    hooks = CycleHooks(env)
    counters = QueueCounters(env)
    freed = FreedEarly(env)
    factory = PacketFactory()
    port, storm_tc, lossy_tc = 2, 3, 1
    storm_src = 4
    storm_queue, lossy_queue = queue_of(port, storm_tc), queue_of(port, lossy_tc)
    storm_group = group_of(storm_src, storm_tc)
    timeout, restore = 3_000, 600
    irq_rises = []
    cells = {}

    def sample(cycle):
        if read(env.dut.irq) and not (irq_rises and irq_rises[-1] == cycle - 1):
            irq_rises.append(cycle)
        return False

    hooks.samplers.append(sample)
    on_emit = env.scoreboard.on_emit

    def counted(cycle, emit_port, cell, sop, eop, length, tc, ce, tag):
        cells[queue_of(emit_port, tc)] = cells.get(queue_of(emit_port, tc), 0) + 1
        return on_emit(cycle, emit_port, cell, sop, eop, length, tc, ce, tag)

    env.scoreboard.on_emit = counted
    # The watchdog times the classes of the egress port's own LOSSLESS entry, so the class is
    # made lossless on the storm's port as well as on its ingress port
    await admission.apply([(regs.lossless(storm_src), 1 << storm_tc), (regs.lossless(port), 1 << storm_tc),
                           (regs.INGRESS_POOL, 1000), (regs.g_alpha(storm_group), 0), (regs.g_headroom(storm_group), 200),
                           (regs.q_min(lossy_queue), 300)])
    await counters.wd_write(regs.WD_TIMEOUT, timeout)
    await counters.wd_write(regs.WD_RESTORE, restore)
    await admission.commit()
    await env.apb.write_ok(regs.INT_ENABLE, regs.INT_STORM)
    env.int_enable = regs.INT_STORM
    env.egress.set_mode("line", [port])
    env.egress.set_mode("fast", [5])

    offered = line_cells_per_cycle(mode, 1500, LOSSY_LOAD)
    source = PacedSource(env, seed=905, factory=factory)
    source.add(port, lossy_tc, rate=offered, cap=60, lengths=(1500, 1500), src_port=1, pri=1)
    source.add(5, 2, rate=0.2, cap=60, lengths=(64, 3000), src_port=0, pri=0)
    env.ingress.source = source
    await env.cycles(1_000)

    async def lossy_rate(cycles):
        start_cycle, start_cells = env.cycle, cells.get(lossy_queue, 0)
        await env.cycles(cycles)
        return (cells.get(lossy_queue, 0) - start_cells) / (env.cycle - start_cycle)

    before = await lossy_rate(3_000)
    env.link.pause(port, storm_tc, True, env.cycle)
    await env.cycles(8)
    freed.queues.add(storm_queue)
    first = factory.serial + 1
    for _ in range(10):
        env.ingress.send(factory.packet(1500, port=port, tc=storm_tc, src_port=storm_src, pri=storm_tc))
    await env.wait_until(lambda: first in env.ingress.last_beat_cycle, 500, "first storm packet sent")
    held_from = env.ingress.last_beat_cycle[first] + APPEND_LATENCY
    problems = []
    await env.wait_until(lambda: any(rise > held_from for rise in irq_rises), timeout + 400, "irq from the storm")
    fired = next(rise for rise in irq_rises if rise > held_from)
    counters.storm_begins(storm_queue)
    if not held_from + timeout - 1 <= fired <= held_from + timeout + WD_LATENCY:
        problems.append(f"irq rose {fired - held_from} cycles after the queue held a paused packet, expected "
                        f"{timeout} to {timeout + WD_LATENCY}")
    status = await env.apb.read_ok(regs.WD_STATUS_LO) | (await env.apb.read_ok(regs.WD_STATUS_HI) << 32)
    if status != 1 << wd_bit(port, storm_tc):
        problems.append(f"WD_STATUS 0x{status:016x} in the storm, expected bit {wd_bit(port, storm_tc)} alone")

    start_cycle, start_cells = env.cycle, cells.get(lossy_queue, 0)
    for _ in range(8):
        env.ingress.send(factory.packet(1500, port=port, tc=storm_tc, src_port=storm_src, pri=storm_tc))
    await poll(env, lambda: env.apb.read_ok(regs.queue_stats(storm_queue)[0]), lambda packets: packets == 0,
               5_000, f"queue {storm_queue} flushed by the watchdog")
    await env.cycles(2_000)
    during = (cells.get(lossy_queue, 0) - start_cells) / (env.cycle - start_cycle)
    free_queue(env.model, storm_queue)
    freed.queues.discard(storm_queue)
    if (await env.apb.read_stats_group(storm_group))[2]:
        problems.append(f"group {storm_group} holds headroom cells in the storm, expected none")

    env.link.pause(port, storm_tc, False, env.cycle)
    await env.cycles(restore + 200)
    counters.storm_ends(storm_queue)
    source.stopped = True
    try:
        await admission.quiet(queues="all", groups="all")
    except ScoreboardError as error:
        problems.append(str(error))
    problems += counters.cross_check()
    await counters.check(problems)
    if counters.wd_drops != 8:
        problems.append(f"model: {counters.wd_drops} watchdog drops, the case sends 8")
    if before < RATE_KEPT * offered:
        problems.append(f"lossy queue {lossy_queue} ran at {before:.4f} cells per cycle before the storm, below "
                        f"its offer {offered:.4f}")
    if during < RATE_KEPT * before:
        problems.append(f"lossy queue {lossy_queue} fell from {before:.4f} to {during:.4f} cells per cycle in the "
                        f"storm and its flush")
    env.log.info("lossy queue %d: %.4f cells per cycle before the storm, %.4f in it (offer %.4f)", lossy_queue,
                 before, during, offered)
    fail_if(problems, "pause storm")
