"""Replica ids per priority group: shared and headroom, XOFF and XON, limits, the pool and the registers."""
import cocotb

from ltm_env import regs
from ltm_env.hooks import CycleHooks, DirectApb
from ltm_env.model import LOSSLESS_DROP
from ltm_env.multicast import McastSource, check_no_ready_low, split_ids_word, start_multicast
from ltm_env.params import NUM_GROUPS, Event, Mode, group_of
from ltm_env.pfc import PfcMonitor
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import Admission, fail_if, first_beat, hold_classes
from ltm_env.traffic import PacketFactory, delayed

# Cycles between the packets of a directed sequence
SPACING = 40
# Cycles a pause must stand before the model counts the paused queues as holding their replicas
PAUSE_SETTLE = 80
# Admission to pfc_xoff for a packet that puts its group into XOFF
XOFF_RAISE_CYCLES = 8
# A group that meets the XON rule without an arrival returns to XON within this many cycles
XON_CYCLES = 72
BROADCAST = 0xFF

A, M, L = Event.ADMIT, Event.MCAST, LOSSLESS_DROP


async def setup(dut, seed, held=range(8)):
    """8x25G with every port's classes paused, so no replica leaves until a test resumes it."""
    env, multicast = await start_multicast(dut, seed, Mode.M8X25G)
    admission = Admission(env)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    env.scoreboard.keep_logs = True
    hold_classes(env, held)
    await env.cycles(PAUSE_SETTLE)
    return env, multicast, admission


def ids_setting(group, limit, headroom):
    return regs.g_mc_ids(group), regs.g_mc_ids_value(limit, headroom)


async def send_spaced(env, factory, packets):
    """(length, mask, src_port, pri, tc) tuples, one every SPACING cycles; returns the serials."""
    plans = []
    serials = []
    start = env.cycle + 8
    for index, (length, mask, src_port, pri, tc) in enumerate(packets):
        packet = factory.packet(length, port_mask=mask, tc=tc, src_port=src_port, pri=pri)
        serials.append(packet[0].serial)
        plans += delayed(packet, start + SPACING * index)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, SPACING * len(packets) + 2_000, "packets sent")
    return serials


def decisions(env, serials):
    """The model's events over the beats of each packet, in order."""
    seen = {serial: [] for serial in serials}
    for _, plan, _, events in env.scoreboard.beat_log:
        if plan.serial in seen:
            seen[plan.serial] += events
    return [seen[serial] for serial in serials]


def expect_events(env, serials, expected, what):
    seen = decisions(env, serials)
    if seen != expected:
        raise ScoreboardError(f"{what}: the model gave {seen}, the test expects {expected}")


async def expect_ids(env, group, expected, what):
    """G_MC_IDS_USED of a group against a value worked out by hand."""
    seen = split_ids_word(await env.apb.read_ok(regs.g_mc_ids_used(group)))
    if seen != expected or env.model.id_counts(group) != expected:
        raise ScoreboardError(f"{what}: G_MC_IDS_USED{group} reads {seen}, the model holds "
                              f"{env.model.id_counts(group)}, expected {expected}")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def shared_then_headroom_xoff_and_xon(dut):
    """A lossless group with a shared id limit of 40 and an id headroom of 32, every port
    paused. Four broadcasts fill 32 shared ids, which leaves room for one more and keeps XON.
    A packet to two ports leaves room 6, below 8, so it raises XOFF within 8 cycles. Four
    broadcasts then fill the id headroom and a fifth is a lossless drop. Resuming ports 0
    to 3 gives back 34 ids, headroom first, which leaves 32 shared and XOFF kept (room 8).
    Port 4 gives back eight more: room 16 and no headroom, so XON within 72 cycles."""
    env, multicast, admission = await setup(dut, 431)
    monitor = PfcMonitor(env)
    model = env.model
    factory = PacketFactory()
    src_port, pri, tc = 2, 3, 1
    group = group_of(src_port, pri)
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.MC_ID_POOL, 200), ids_setting(group, 40, 32)])

    def broadcast(mask=BROADCAST):
        return (64, mask, src_port, pri, tc)

    serials = await send_spaced(env, factory, [broadcast()] * 4 + [broadcast(0b11)] + [broadcast()] * 5)
    expect_events(env, serials, [[A]] * 9 + [[L]], "shared, then headroom, then a lossless drop")
    raised = monitor.change_after(group, 1, 0)
    trigger = first_beat(env, serials[4])
    env.log.info("XOFF of group %d at cycle %s, the packet leaving room 6 had its first beat at %d", group,
                 raised, trigger)
    if raised is None or not trigger < raised <= trigger + XOFF_RAISE_CYCLES:
        raise ScoreboardError(f"pfc_xoff bit {group} rose at cycle {raised}, expected within {XOFF_RAISE_CYCLES} "
                              f"cycles after cycle {trigger}, when the shared ids were left with room 6")
    await multicast.held(queues="all", admission=admission)
    await expect_ids(env, group, (34, 32), "shared limit and id headroom full")

    hold_classes(env, range(4), on=False)
    await multicast.held(queues="all", admission=admission)
    await expect_ids(env, group, (32, 0), "34 ids back, headroom first")
    if not monitor.level_at(group, env.cycle):
        raise ScoreboardError(f"pfc_xoff bit {group} fell with 32 shared ids and room 8, where it must be kept")

    hold_classes(env, [4], on=False)
    await env.wait_until(lambda: model.id_counts(group) == (24, 0), 4_000, "port 4's replicas started")
    learned = env.cycle
    await env.wait_until(lambda: not monitor.level_at(group, env.cycle) or env.cycle > learned + XON_CYCLES + 8,
                         XON_CYCLES + 16, "XON or its deadline")
    fell = monitor.change_after(group, 0, raised)
    env.log.info("XON of group %d at cycle %s, the model saw its last return at %d", group, fell, learned)
    if fell is None or fell > learned + XON_CYCLES:
        raise ScoreboardError(f"pfc_xoff bit {group} still set {XON_CYCLES} cycles after the group reached 24 "
                              f"shared ids, room 16, and no headroom (fell at {fell})")
    await multicast.held(queues="all", admission=admission)
    await expect_ids(env, group, (24, 0), "eight more back")

    hold_classes(env, range(8), on=False)
    await multicast.quiet(admission=admission)
    fail_if(monitor.problems, "PFC frames")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def lossy_limit_and_shared_pool(dut):
    """A shared id pool of 48. Lossy group (1, 1) has a shared id limit of 16, so its third
    broadcast is a multicast drop while its unicast passes. Lossy group (4, 0), without a
    limit of its own, then takes the other 32 ids and its fifth broadcast is dropped, and
    so is a packet to two ports of group (5, 6): the pool is shared. A lossless group with
    id headroom goes to its headroom instead."""
    env, multicast, admission = await setup(dut, 432)
    factory = PacketFactory()
    limited, other, third, lossless = group_of(1, 1), group_of(4, 0), group_of(5, 6), group_of(6, 2)
    await admission.apply([(regs.MC_ID_POOL, 48), ids_setting(limited, 16, 0), (regs.lossless(6), 1 << 2),
                           ids_setting(lossless, env.model.num_replicas, 16)])
    packets = [(64, BROADCAST, 1, 1, 0)] * 3 + [(300, 0b1, 1, 1, 0)] + [(64, BROADCAST, 4, 0, 2)] * 5
    packets += [(64, 0b0110, 5, 6, 3), (700, BROADCAST, 6, 2, 4)]
    serials = await send_spaced(env, factory, packets)
    expect_events(env, serials, [[A], [A], [M], [A], [A], [A], [A], [A], [M], [M], [A]],
                  "group limit, shared pool, id headroom")
    await multicast.held(queues="all", admission=admission)
    for group, expected in ((limited, (16, 0)), (other, (32, 0)), (third, (0, 0)), (lossless, (0, 8))):
        await expect_ids(env, group, expected, "limit and pool")
    used = await env.apb.read_ok(regs.MC_IDS_USED)
    if used != 48:
        raise ScoreboardError(f"MC_IDS_USED reads {used}, expected the whole pool of 48")
    hold_classes(env, range(8), on=False)
    await multicast.quiet(admission=admission)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def broken_partition_drops_as_multicast(dut):
    """MC_ID_POOL at NUM_REPLICAS next to a lossless group with 64 ids of headroom breaks the
    partition. A lossy group takes all ids but eight, the lossless group's first broadcast
    takes the last eight into the shared pool, and its second, which would fit in its id
    headroom, finds no free id in the block and is a multicast drop."""
    env, multicast, admission = await setup(dut, 433)
    model = env.model
    factory = PacketFactory()
    group = group_of(3, 2)
    await admission.apply([(regs.lossless(3), 1 << 2), ids_setting(group, model.num_replicas, 64)])
    fill = model.num_replicas // 8 - 1
    plans = []
    for index in range(fill):
        plans += factory.packet(64, port_mask=BROADCAST, tc=index % 8, src_port=0, pri=0)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 20 * fill, "lossy broadcasts sent")
    serials = await send_spaced(env, factory, [(64, BROADCAST, 3, 2, 6)] * 2 + [(64, 0b11, 0, 0, 6)])
    expect_events(env, serials, [[A], [M], [M]], "the block's ids gone")
    await multicast.held(queues="all", admission=admission, limit=40_000)
    await expect_ids(env, group, (8, 0), "last eight ids")
    await expect_ids(env, group_of(0, 0), (model.num_replicas - 8, 0), "lossy fill")
    hold_classes(env, range(8), on=False)
    await multicast.quiet(admission=admission, limit=60_000)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def failed_packet_gives_ids_back(dut):
    """A lossless group with a shared id limit of 16 and an id headroom of 8. After two
    broadcasts, a three-cell broadcast goes to the id headroom and fails on its cell count.
    Its eight ids come back at once, so the next broadcast fits in the headroom instead of
    being a lossless drop."""
    env, multicast, admission = await setup(dut, 434)
    factory = PacketFactory()
    src_port, pri, tc = 2, 3, 1
    group = group_of(src_port, pri)
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.MC_ID_POOL, 100), ids_setting(group, 16, 8)])
    serials = await send_spaced(env, factory, [(64, BROADCAST, src_port, pri, tc)] * 2)
    short = factory.packet(600, port_mask=BROADCAST, tc=tc, src_port=src_port, pri=pri, beats=2)
    env.ingress.send(delayed(short, env.cycle + SPACING))
    await env.wait_until(env.ingress.idle, 1_000, "short packet sent")
    serials += [short[0].serial] + await send_spaced(env, factory, [(64, BROADCAST, src_port, pri, tc)])
    expect_events(env, serials, [[A], [A], [A, Event.CELL_COUNT], [A]], "ids of a failed packet")
    await multicast.held(queues="all", admission=admission)
    await expect_ids(env, group, (16, 8), "the failed packet's ids reused")
    hold_classes(env, range(8), on=False)
    await multicast.quiet(admission=admission)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def ids_near_limits_under_traffic(dut):
    """4x50G at line rate, overloaded by unicast and by multicast of two groups to two to four
    ports: lossless group (2, 3) with a shared id limit of 48 and 64 ids of headroom, lossy
    group (5, 1) limited to 32, and a shared id pool of 96. Ids are given back by pops all
    the time, so decisions near the limits are left open and settled by what the ports
    show. At the drained quiet points every id is back and the multicast and lossless drop
    counters match the model."""
    env, multicast = await start_multicast(dut, 436, Mode.M4X50G)
    admission = Admission(env)
    monitor = PfcMonitor(env)
    model = env.model
    env.egress.set_mode("line")
    env.egress.release_delay = (1, 40)
    lossless, lossy = group_of(2, 3), group_of(5, 1)
    await admission.apply([(regs.lossless(2), 1 << 3), (regs.MC_ID_POOL, 96), ids_setting(lossless, 48, 64),
                           ids_setting(lossy, 32, 0)])
    source = McastSource(env, seed=436)
    for port in range(4):
        source.add(port, 0, rate=0.06, cap=300, lengths=(64, 1500), src_port=port, pri=0)
    for src_port, pri, tc in ((2, 3, 2), (5, 1, 5)):
        source.add_mask(0, tc, rate=0.04, cap=1 << 30, lengths=(64, 600), src_port=src_port, pri=pri,
                        fanout=(2, 4), mask_ports=range(4))
    env.ingress.stats.clear()
    for _ in range(2):
        env.ingress.source = source
        source.stopped = False
        await env.cycles(6_000)
        source.stopped = True
        await multicast.quiet(admission=admission, limit=60_000)
    stats = multicast.stats()
    env.log.info("ids near their limits: %s; multicast drops %d, lossless drops %d, peak id headroom %d",
                 stats, model.events[Event.MCAST], model.events[LOSSLESS_DROP], model.peak_id_headroom[lossless])
    check_no_ready_low(env, "ids near their limits")
    if not (stats.get("maybe_dropped", 0) and model.events[Event.MCAST] and model.peak_id_headroom[lossless]):
        raise ScoreboardError(f"the run did not reach the id limits: {stats}")
    fail_if(monitor.problems, "PFC frames")


async def timed_read(env, direct, addr):
    await env.wait_until(lambda: not direct.busy(), 64, "direct APB idle")
    await env.cycles(2)
    direct.start(addr)
    await env.wait_until(lambda: direct.result is not None, 64, f"read of 0x{addr:04x}")
    return direct.result


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def id_registers(dut):
    """Reset values, ranges and refusals of MC_ID_POOL and G_MC_IDS, read-only use registers,
    shadow and commit, and one wait state on a G_MC_IDS_USED read and none on the others."""
    env, multicast, admission = await setup(dut, 435, held=())
    model = env.model
    apb = env.apb
    count = model.num_replicas
    problems = []

    def expect(what, seen, expected):
        if seen != expected:
            problems.append(f"{what}: read {seen}, expected {expected}")

    expect("MC_ID_POOL after reset", await apb.read_ok(regs.MC_ID_POOL), count)
    expect("MC_IDS_USED after reset", await apb.read_ok(regs.MC_IDS_USED), 0)
    for group in range(NUM_GROUPS):
        expect(f"G_MC_IDS{group} after reset", await apb.read_ok(regs.g_mc_ids(group)), count)
        expect(f"G_MC_IDS_USED{group} after reset", await apb.read_ok(regs.g_mc_ids_used(group)), 0)

    # Ranges: a field above NUM_REPLICAS or a bit outside the fields is refused and changes nothing
    group = 13
    cases = [(regs.MC_ID_POOL, count + 1, True), (regs.MC_ID_POOL, 1 << 16, True), (regs.MC_ID_POOL, 0, False),
             (regs.MC_ID_POOL, count, False),
             (regs.g_mc_ids(group), regs.g_mc_ids_value(count + 1, 0), True),
             (regs.g_mc_ids(group), regs.g_mc_ids_value(0, count + 1), True),
             (regs.g_mc_ids(group), 1 << 14, True), (regs.g_mc_ids(group), 1 << 30, True),
             (regs.g_mc_ids(group), 1 << 31, True), (regs.g_mc_ids(group), regs.g_mc_ids_value(count, count), False),
             (regs.g_mc_ids(group), regs.g_mc_ids_value(0, 0), False),
             (regs.g_mc_ids(group), regs.g_mc_ids_value(123, 456), False)]
    for addr, value, refused in cases:
        before = await apb.read_ok(addr)
        await admission.write(addr, value, refused=refused)
        expect(f"0x{addr:04x} after {'refused' if refused else 'accepted'} write of 0x{value:x}",
               await apb.read_ok(addr), before if refused else value)
    for addr in (regs.MC_IDS_USED, regs.g_mc_ids_used(group)):
        if not await apb.write(addr, 0):
            problems.append(f"write to read-only 0x{addr:04x} accepted")
    if not await apb.write(regs.MC_ID_POOL, 5, strb=0b0011):
        problems.append("MC_ID_POOL write with pstrb 0011 accepted")
    expect("MC_ID_POOL after a partial write", await apb.read_ok(regs.MC_ID_POOL), count)
    for addr in (0x201C, regs.g_mc_ids_used(NUM_GROUPS)):
        _, error = await apb.read(addr)
        if not error:
            problems.append(f"read of unmapped 0x{addr:04x} answered without pslverr")

    # Shadow and live: a pool of 0 written but not committed still admits
    factory = PacketFactory()
    await admission.write(regs.MC_ID_POOL, 0)
    serials = await send_spaced(env, factory, [(64, 0b11, 0, 0, 0)])
    await admission.commit()
    serials += await send_spaced(env, factory, [(64, 0b11, 0, 0, 0)])
    await admission.apply([(regs.MC_ID_POOL, count), ids_setting(group_of(0, 0), 1, 0)])
    serials += await send_spaced(env, factory, [(64, 0b11, 0, 0, 0), (64, 0b11, 0, 1, 0)])
    expect("outcomes around the commits", decisions(env, serials), [[A], [M], [M], [A]])
    await multicast.quiet(admission=admission)

    # Wait states, with ids held so the statistic is not zero
    hold_classes(env, range(8))
    await env.cycles(PAUSE_SETTLE)
    await send_spaced(env, factory, [(64, BROADCAST, 5, 5, 5)])
    await multicast.held(queues="all", admission=admission)
    direct = DirectApb(env, CycleHooks(env))
    for addr, waits, value in ((regs.g_mc_ids_used(group_of(5, 5)), 1, 8), (regs.MC_IDS_USED, 0, 8),
                               (regs.MC_ID_POOL, 0, count), (regs.g_mc_ids(group), 0, regs.g_mc_ids_value(123, 456))):
        result = await timed_read(env, direct, addr)
        expect(f"0x{addr:04x} (wait states, pslverr, data)", (result["wait_states"], result["error"], result["data"]),
               (waits, 0, value))
    hold_classes(env, range(8), on=False)
    await multicast.quiet(admission=admission)
    fail_if(problems, "replica id registers")
