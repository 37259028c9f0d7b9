"""Admission thresholds, headroom and XOFF state against the reference model."""
import random

import cocotb

from ltm_env import admission_selftest, regs
from ltm_env.env import LtmEnv
from ltm_env.hooks import ReleaseLog
from ltm_env.model import LOSSLESS_DROP
from ltm_env.params import MAX_PKT_BYTES, Event, Mode, group_of, queue_of
from ltm_env.pfc import PfcMonitor, headroom_cells, round_trip_cycles
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import bring_up, fail_if, first_beat, hold_classes
from ltm_env.traffic import PacketFactory

# Bounds of the interface document
XOFF_RAISE_CYCLES = 8
XON_CYCLES = 72
# A release driven in cycle t reaches the ingress counters in t + 3
RELEASE_LANDS = 3
ALPHA_CODES = list(range(11)) + [regs.ALPHA_NO_LIMIT]



def random_length(rng):
    pick = rng.random()
    if pick < 0.3:
        return rng.randint(1, 256)
    if pick < 0.7:
        return rng.randint(257, 4096)
    return rng.randint(4097, MAX_PKT_BYTES)




@cocotb.test()
async def admission_model(dut):
    """The admission part of the reference model on its own."""
    count = admission_selftest.run_all()
    dut._log.info("%d admission model checks passed", count)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def random_settings_held(dut):
    """Random pools, minimums, alpha codes, headroom and lossless masks; bursts of random
    packets to held queues, so that every decision, split and count is exact, then drained."""
    env = LtmEnv(dut, seed=201, max_cycles=400_000)
    rng = random.Random(201)
    ports = range(4)
    admission = await bring_up(env, Mode.M4X50G, hold=ports)
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    env.egress.release_delay = (1, 8)

    for round_index in range(6):
        settings = [(regs.EGRESS_POOL, rng.randint(50, 700)), (regs.INGRESS_POOL, rng.randint(50, 700))]
        for queue in range(32):
            settings.append((regs.q_min(queue), rng.choice([0, 0, rng.randint(1, 60)])))
            settings.append((regs.q_alpha(queue), rng.choice(ALPHA_CODES)))
        for group in range(64):
            settings.append((regs.g_alpha(group), rng.choice(ALPHA_CODES)))
            settings.append((regs.g_headroom(group), rng.choice([0, rng.randint(1, 120)])))
            settings.append((regs.g_xon_hyst(group), rng.randint(0, 40)))
        for port in range(8):
            settings.append((regs.lossless(port), rng.choice([0, 1 << rng.randrange(8), 0x0F, 0xA5 & 0xF0])))
        await admission.apply(settings)

        count = rng.randint(120, 220)
        plans = []
        for _ in range(count):
            packet = factory.packet(random_length(rng), port=rng.choice(ports), tc=rng.randrange(8),
                                    src_port=rng.randrange(8), pri=rng.randrange(8))
            plans += packet
        env.ingress.gap_prob = rng.choice([0.0, 0.3])
        env.ingress.send(plans)
        await admission.quiet(drain=False, queues="all", groups="all", limit=40_000)
        events = env.model.events
        env.log.info("round %d held: %d admitted, %d threshold drops, %d lossless drops so far, "
                     "egress use %d, ingress use %d", round_index, events[Event.ADMIT],
                     events[Event.THRESHOLD], events[LOSSLESS_DROP], env.model.occ.egress_used(),
                     env.model.occ.ingress_used())
        hold_classes(env, ports, on=False)
        await admission.quiet(queues="all", groups="all", limit=60_000)
        hold_classes(env, ports, on=True)
        await env.cycles(8)
    if not env.model.events[Event.THRESHOLD] or not env.model.events[LOSSLESS_DROP]:
        raise ScoreboardError("the random settings never dropped by threshold or lossless drop")
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def dr1_reserved_tags_keep_xoff(dut):
    """DR-1: a lossless group alternates between a queue under its minimum, which drains,
    and a paused queue. Reserved releases come off reserved, so shared grows with the paused
    queue alone and XOFF fires when it reaches the limit."""
    env = LtmEnv(dut, seed=202)
    admission = await bring_up(env, Mode.M2X100G, hold=[1])
    monitor = PfcMonitor(env)
    src_port, pri = 2, 3
    group = group_of(src_port, pri)
    draining, paused = queue_of(0, 1), queue_of(1, 1)
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.q_min(draining), 40),
                           (regs.INGRESS_POOL, 2048), (regs.g_alpha(group), 3),
                           (regs.g_headroom(group), 200), (regs.g_xon_hyst(group), 8)])
    factory = PacketFactory()
    crossing = None
    for index in range(60):
        env.ingress.send(factory.packet(512, port=0, tc=1, src_port=src_port, pri=pri))
        await env.cycles(12)
        env.ingress.send(factory.packet(1024, port=1, tc=1, src_port=src_port, pri=pri))
        serial = factory.serial
        await env.wait_until(env.ingress.idle, 200, "packet sent")
        await env.cycles(12)
        if crossing is not None:
            break
        if True in env.model.xoff[group]:
            # A packet at the boundary may or may not put the group in XOFF, the next one does
            crossing = serial
            if env.model.xoff[group] == {True}:
                break
    if crossing is None:
        raise ScoreboardError(f"XOFF never predicted: group counts {env.model.group_counts(group)}")
    first = first_beat(env, crossing)
    rise = monitor.change_after(group, 1, first)
    if env.model.xoff[group] != {True}:
        raise ScoreboardError(f"model: group {group} XOFF state {env.model.xoff[group]}")
    if rise is None or rise - first_beat(env, serial) > XOFF_RAISE_CYCLES:
        raise ScoreboardError(f"group {group} shared {env.model.occ.group_shared[group]} reached its limit "
                              f"{env.model.group_limit(group)}: pfc_xoff rose at {rise}, the packet's first "
                              f"beat was accepted at {first_beat(env, serial)}")
    fired = index
    env.log.info("DR-1: XOFF after %d pairs, group counts %s", fired + 1, env.model.group_counts(group))
    await admission.quiet(drain=False, queues=[draining, paused], groups=[group])
    resv, shared, headroom = env.model.group_counts(group)
    if resv != 0 or shared + headroom != env.model.occ.queue_shared[paused]:
        raise ScoreboardError(f"group counts {(resv, shared, headroom)} after the draining queue emptied")
    hold_classes(env, [1], on=False)
    await admission.quiet(queues="all", groups="all")
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def dr10_jumbo_into_headroom_holds_xoff(dut):
    """DR-10: a jumbo that crosses the shared limit goes to headroom while shared stays
    below the limit, and XOFF holds while headroom is above zero, also when a lossy group
    drains and raises the limit."""
    env = LtmEnv(dut, seed=203)
    admission = await bring_up(env, Mode.M2X100G, hold=[0, 1])
    monitor = PfcMonitor(env)
    src_port, pri = 4, 5
    group = group_of(src_port, pri)
    lossy = group_of(6, 0)
    # Limit (INGRESS_POOL - I) >> 2 with code 5: about 40 with 200 cells in use
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.INGRESS_POOL, 400),
                           (regs.g_alpha(group), 5), (regs.g_headroom(group), 72),
                           (regs.g_xon_hyst(group), 4)])
    factory = PacketFactory()
    for _ in range(8):
        env.ingress.send(factory.packet(200 * 256 // 8, port=1, tc=0, src_port=6, pri=0))
    env.ingress.send(factory.packet(30 * 256, port=0, tc=5, src_port=src_port, pri=pri))
    await admission.quiet(drain=False, queues="all", groups=[group, lossy])
    if env.model.xoff[group] != {False}:
        raise ScoreboardError(f"setup: group {group} {env.model.group_counts(group)} with limit "
                              f"{env.model.group_limit(group)} is not in XON")

    env.ingress.send(factory.packet(MAX_PKT_BYTES, port=0, tc=5, src_port=src_port, pri=pri))
    start = env.cycle
    await env.wait_until(env.ingress.idle, 200, "jumbo sent")
    first = first_beat(env, factory.serial)
    rise = await monitor.wait_level(group, 1, start, 100, "XOFF of the jumbo")
    counts = env.model.group_counts(group)
    if counts[2] != 36:
        raise ScoreboardError(f"model: jumbo not charged to headroom, group counts {counts}")
    if rise is None or rise - first > XOFF_RAISE_CYCLES:
        raise ScoreboardError(f"pfc_xoff of group {group} rose at {rise}, first beat accepted at {first}; "
                              f"expected within {XOFF_RAISE_CYCLES} cycles, shared {counts[1]} stays below "
                              f"limit {env.model.group_limit(group)} with 36 cells of headroom")

    # The lossy group drains and raises the limit far above shared; headroom keeps XOFF
    hold_classes(env, [1], on=False)
    await admission.quiet(drain=False, queues="all", groups=[group, lossy])
    if not monitor.level_at(group, env.cycle):
        raise ScoreboardError(f"XON with 36 cells in headroom after the lossy group drained (limit now "
                              f"{env.model.group_limit(group)})")
    hold_classes(env, [0], on=False)
    await admission.quiet(queues="all", groups="all")
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


async def sr1_case(env, admission, monitor, code, bulk_cells, label):
    """Fill a lossless group to its limit, drain it and wait for XON."""
    src_port, pri = 3, 2
    group = group_of(src_port, pri)
    factory = PacketFactory()
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.INGRESS_POOL, 4000),
                           (regs.g_alpha(group), code), (regs.g_headroom(group), 100),
                           (regs.g_xon_hyst(group), 36)])
    for _ in range(bulk_cells // 36):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=1, tc=7, src_port=7, pri=7))
    await admission.quiet(drain=False, queues="all", groups="all", limit=40_000)
    limit = env.model.group_limit(group)
    if not 0 < limit < 36:
        raise ScoreboardError(f"{label}: setup gives limit {limit}, expected below the hysteresis of 36")
    cells = 0
    while env.model.xoff[group] != {True}:
        env.ingress.send(factory.packet(256, port=0, tc=2, src_port=src_port, pri=pri))
        await env.wait_until(env.ingress.idle, 100, "packet sent")
        cells += 1
    await admission.quiet(drain=False, queues="all", groups=[group])
    if not monitor.level_at(group, env.cycle):
        raise ScoreboardError(f"{label}: no XOFF with shared {env.model.occ.group_shared[group]} at limit {limit}")

    releases = ReleaseLog(env)
    drain_start = env.cycle
    hold_classes(env, [0], on=False)
    await env.wait_until(lambda: env.model.occ.group_shared[group] == 0 and not env.egress.releases,
                         5_000, "group drained")
    last = max(cycle for cycle, _, tag in releases.entries if (tag >> 1) & 0x3F == group)
    await monitor.wait_level(group, 0, last, XON_CYCLES + RELEASE_LANDS + 8, "XON")
    fall = monitor.change_after(group, 0, drain_start)
    env.log.info("SR-1 %s: limit %d, hysteresis 36, XOFF after %d cells, XON %s cycles after the last "
                 "release", label, limit, cells, None if fall is None else fall - last)
    if fall is not None and fall < last:
        raise ScoreboardError(f"{label}: group {group} back to XON at {fall}, before its last release at {last}")
    if fall is None or fall - last > XON_CYCLES + RELEASE_LANDS:
        raise ScoreboardError(f"{label}: empty group {group} not back to XON within {XON_CYCLES} cycles of "
                              f"its last release landing (limit {limit} below hysteresis 36)")
    hold_classes(env, [1], on=False)
    await admission.quiet(queues="all", groups="all", limit=40_000)
    hold_classes(env, [0, 1], on=True)
    await env.cycles(8)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def sr1_empty_group_gets_xon(dut):
    """SR-1: a limit below the hysteresis, with alpha 1/128 (limit 31 of 4,000 free) and
    with alpha 1/4 under bulk load (about 120 cells free)."""
    env = LtmEnv(dut, seed=204)
    admission = await bring_up(env, Mode.M2X100G, hold=[0, 1])
    monitor = PfcMonitor(env)
    await sr1_case(env, admission, monitor, 0, 0, "alpha 1/128")
    await sr1_case(env, admission, monitor, 5, 3888, "alpha 1/4 under bulk load")
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def sr2_headroom_reversal(dut):
    """SR-2, headroom form: a lossless group at its shared limit takes a 36-cell packet
    into headroom, 20 older cells of the group are released during its beats and it fails
    at its last beat. Headroom ends at 0 and shared 20 lower."""
    env = LtmEnv(dut, seed=205)
    admission = await bring_up(env, Mode.M2X100G, hold=[0, 1])
    monitor = PfcMonitor(env)
    releases = ReleaseLog(env)
    src_port, pri = 5, 1
    group = group_of(src_port, pri)
    factory = PacketFactory()
    # Limit ((1980 - I) << 1) >> 7: exactly 30 with 30 cells in use
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.INGRESS_POOL, 1980),
                           (regs.g_alpha(group), 1), (regs.g_headroom(group), 36)])
    for _ in range(5):
        env.ingress.send(factory.packet(4 * 256, port=1, tc=1, src_port=src_port, pri=pri))
    env.ingress.send(factory.packet(10 * 256, port=0, tc=6, src_port=src_port, pri=pri))
    await admission.quiet(drain=False, queues="all", groups=[group])
    before = env.model.group_counts(group)
    if before[1] < env.model.group_limit(group) or before[1] != 30:
        raise ScoreboardError(f"setup: group counts {before}, limit {env.model.group_limit(group)}")

    failing = factory.packet(MAX_PKT_BYTES, port=0, tc=1, src_port=src_port, pri=pri, beats=36, eop_at=36)
    start = env.cycle + 4
    for index, plan in enumerate(failing):
        plan.not_before = start + 8 * index
    env.ingress.send(failing)
    await env.wait_until(lambda: failing[0].serial in env.ingress.last_beat_cycle, 100, "first beat")
    if env.model.group_counts(group)[2] != 36:
        raise ScoreboardError(f"model: the packet did not go to headroom, {env.model.group_counts(group)}")
    hold_classes(env, [1], on=False)
    await env.wait_until(env.ingress.idle, 1_000, "failing packet sent")
    last = env.ingress.last_beat_cycle[failing[0].serial]
    released = sum(1 for cycle, _, tag in releases.entries if cycle < last - RELEASE_LANDS
                   and (tag >> 1) & 0x3F == group)
    if released != 20:
        raise ScoreboardError(f"{released} cells of the group released during the beats, the case needs 20")
    await admission.quiet(drain=False, queues="all", groups=[group])
    after = env.model.group_counts(group)
    if after != (0, before[1] - 20, 0):
        raise ScoreboardError(f"model: group counts {after} after the failure, expected (0, "
                              f"{before[1] - 20}, 0)")
    hold_classes(env, [0], on=False)
    await admission.quiet(queues="all", groups="all")
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def sr6_pool_free_check(dut):
    """SR-6: a lossy group with alpha 8 and 5 shared cells free is offered a 36-cell frame,
    which is dropped. A lossless group with the headroom of a 10 km cable then still finds
    all of it."""
    env = LtmEnv(dut, seed=206)
    admission = await bring_up(env, Mode.M2X100G, hold=[0, 1])
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    lossy, lossless_port, pri = group_of(6, 6), 2, 4
    group = group_of(lossless_port, pri)
    headroom = headroom_cells(round_trip_cycles(10_000), MAX_PKT_BYTES, Mode.M8X25G)
    # irq from the lossless drop status, checked at every quiet point
    await env.apb.write_ok(regs.INT_ENABLE, regs.INT_LOSSLESS_DROP)
    env.int_enable = regs.INT_LOSSLESS_DROP
    await admission.apply([(regs.INGRESS_POOL, 365), (regs.g_alpha(lossy), 10),
                           (regs.lossless(lossless_port), 1 << pri), (regs.g_alpha(group), 0),
                           (regs.g_headroom(group), headroom)])
    for _ in range(10):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=1, tc=0, src_port=0, pri=0))
    await admission.quiet(drain=False, queues="all", groups="all")
    free = env.model.pool_free()[1]
    if free != 5:
        raise ScoreboardError(f"setup: {free} shared cells free, expected 5")
    env.ingress.send(factory.packet(MAX_PKT_BYTES, port=1, tc=6, src_port=6, pri=6))
    await admission.quiet(drain=False, queues="all", groups="all")
    if env.model.events[Event.THRESHOLD] != 1:
        raise ScoreboardError("model: the 36-cell lossy frame with limit 40 and 5 cells free was not dropped")

    jumbos = headroom // 36
    for _ in range(jumbos):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=0, tc=4, src_port=lossless_port, pri=pri))
    rest = headroom - 36 * jumbos
    if rest:
        env.ingress.send(factory.packet(rest * 256, port=0, tc=4, src_port=lossless_port, pri=pri))
    env.ingress.send(factory.packet(256, port=0, tc=4, src_port=lossless_port, pri=pri))
    await admission.quiet(drain=False, queues="all", groups="all", limit=40_000)
    counts = env.model.group_counts(group)
    env.log.info("SR-6: headroom %d cells for 10 km, group counts %s, lossless drops %d", headroom, counts,
                 env.model.events[LOSSLESS_DROP])
    if counts[2] != headroom or env.model.events[LOSSLESS_DROP] != 1:
        raise ScoreboardError(f"model: group counts {counts}, expected all {headroom} cells of headroom "
                              f"used and only the last cell dropped")
    hold_classes(env, [0, 1], on=False)
    await admission.quiet(queues="all", groups="all", limit=60_000)
    fail_if(monitor.problems, "pfc_send and pfc_quanta")
