"""Two-lane corners of aging, flush and failed packets that the other two-lane modules leave out."""
import random
from dataclasses import replace

import cocotb

from ltm_env import regs
from ltm_env.counters import Q_DROP_STORM, Q_ENQ_PKTS, DirectReads, QueueCounters
from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks, DirectApb, EmitLog
from ltm_env.maintenance import FreedEarly, free_queue, poll, read_flush_done, wait_flush_done
from ltm_env.multicast import Multicast, Replica, check_no_ready_low, num_replicas, start_multicast
from ltm_env.params import MODE_4X100G, MODE_8X50G, NUM_CLASSES, NUM_PORTS, Event, group_of, queue_of
from ltm_env.sched_model import AGE_REMOVE_CYCLES, AgedHeads, AgingBounds, QueueBytes, SchedSettings
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.thresholds import Admission, bring_up, fail_if, hold_classes
from ltm_env.traffic import PacketFactory, delayed
from test_flush import settle_queue
from test_tl_failures import check_events, conservation, start
from test_tl_replicas import broadcasts, ids_used
from test_watchdog import PinLog, clear_pause, enable_storm_irq, set_watchdog

# Pick limit of a 4x100G port in committed cells
COMMIT_LIMIT = 4
# Two slots of a 4x100G port
RELEASE_WINDOW = 4
DECISION_CYCLES = 4
PICK_SLACK = 16
AGE_TICK = 64
AGE_LIMIT_TICKS = 6


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def flush_meets_picks_and_appends_4x100g(dut):
    """4x100G: queue 2 (port 0, half 0) is picked in every slot of its port while both lanes
    append to it, and is flushed eight times, each write 0 to 7 cycles after the queue is seen
    backlogged. At most the pick limit of packets leaves after the write, the packets appended
    while the flush is pending are removed too, and FLUSH_DONE returns to 1."""
    env = LtmEnv(dut, seed=761, max_cycles=150_000)
    emits = EmitLog(env)
    freed_early = FreedEarly(env)
    await env.start_and_init()
    await env.bring_up(MODE_4X100G)
    hooks = CycleHooks(env)
    direct = DirectApb(env, hooks)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    flushed = queue_of(0, 2)
    source = PacedSource(env, seed=761)
    flows = [source.add(0, 2, rate=0.35, cap=48, lengths=(1, 256), src_port=src_port, pri=2) for src_port in (2, 3)]
    source.add(1, 6, rate=0.2, cap=64, lengths=(64, 3000), src_port=1, pri=0)
    env.ingress.source = source
    await env.cycles(1_500)
    problems = []
    figures = []

    for offset in range(8):
        await env.wait_until(lambda: env.model.unpopped(flushed) > 8, 2_000, f"queue {flushed} backlogged")
        await env.cycles(offset)
        freed_early.queues.add(flushed)
        direct.start(regs.QUEUE_FLUSH, flushed)
        await env.wait_until(lambda: direct.result is not None, 32, "flush write")
        access = direct.result["end"] - 1
        waiting = len(env.model.pending[flushed])
        known = {id(packet) for packet in env.model.pending[flushed]}
        admitted = set()
        await env.cycles(4)
        pending_read = await read_flush_done(env, flushed)

        # Arrivals go on while the flush is pending
        for _ in range(300):
            await env.cycles(1)
            admitted |= {id(packet) for packet in env.model.pending[flushed]} - known
        for flow in flows:
            flow.enabled = False
        model = env.model
        await env.wait_until(lambda: not any(lane.packet is not None and lane.packet.queue == flushed
                                             for lane in model.open_packets()),
                             2_000, f"last packet of queue {flushed} received")
        appended = len(admitted)
        await wait_flush_done(env, flushed, 20_000)
        await settle_queue(env, emits, flushed, quiet_cycles=400)
        late = emits.starts_after(flushed, access)
        free_queue(env.model, flushed)
        freed_early.queues.discard(flushed)
        figures.append(f"offset {offset}: {waiting} waiting, {appended} appended while pending, "
                       f"{len(late)} left after the write")
        if pending_read:
            problems.append(f"offset {offset}: FLUSH_DONE of queue {flushed} read 1 while the flush was pending")
        if len(late) > min(COMMIT_LIMIT, waiting):
            problems.append(f"offset {offset}: {len(late)} packets of queue {flushed} started after the flush "
                            f"write, {[int(start - access) for start in late]} cycles after its access cycle")
        if not appended:
            problems.append(f"offset {offset}: no packet arrived while the flush was pending")
        for flow in flows:
            flow.enabled = True
        await env.cycles(600)
        if not emits.starts_after(flushed, env.cycle - 600):
            problems.append(f"offset {offset}: queue {flushed} sent nothing in 600 cycles after its flush")

    source.stopped = True
    await env.quiet(queues="all", groups="all")
    env.log.info("flushes of queue %d against its picks: %s", flushed, "; ".join(figures))
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def pick_while_head_ages_4x100g(dut):
    """DR-3 in 4x100G. In each queue of ports 0 and 1 (one per half) a head X is queued from its
    own lane, and a young packet Y behind it just before the class is released for two slots of
    its port, at an offset that sweeps from before X may age to after it must have been removed.
    X leaves or is aged, never both, and Y always leaves normally."""
    env = LtmEnv(dut, seed=762, max_cycles=100_000)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(MODE_4X100G)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 8)
    tick, limit = 64, 12
    classes = range(NUM_CLASSES)
    bounds = AgingBounds(tick, {tc: limit for tc in classes})
    counted = QueueBytes(env)
    aged = AgedHeads(env, bounds)
    await settings.age_tick(tick)
    for tc in classes:
        await settings.age_limit(tc, limit)
    await settings.commit()
    queues = [queue_of(port, tc) for port in range(2) for tc in classes]
    for queue in queues:
        env.link.pause(queue // 8, queue % 8, True, env.cycle)
    await env.cycles(8)

    earliest = limit * tick - 8
    latest = (limit + 1) * tick + DECISION_CYCLES + AGE_REMOVE_CYCLES + 8
    offsets = list(range(earliest, latest, 2))
    random.Random(762).shuffle(offsets)
    factory = PacketFactory()
    outcomes = {"picked before aging": 0, "picked after aging": 0, "aged before the pick": 0}
    problems = []
    trials = 0

    while offsets:
        batch = [(queue, offsets.pop()) for queue in queues[:len(offsets)]]
        heads = {}
        for queue, _ in batch:
            plans = factory.packet(64, port=queue // 8, tc=queue % 8, src_port=queue // 8, pri=queue % 8)
            heads[queue] = plans[0].serial
            env.ingress.send(plans)
        await env.wait_until(lambda: all(serial in aged.last_beat for serial in heads.values()), 500, "heads sent")

        # Y and the release windows, in cycle order
        events = []
        behind = {}
        for queue, offset in batch:
            opens = aged.last_beat[heads[queue]] + offset
            events.append((opens - 12, "send", queue))
            events.append((opens, "open", queue))
            events.append((opens + RELEASE_WINDOW, "close", queue))
        events.sort()
        for cycle, what, queue in events:
            if what == "send":
                plans = delayed(factory.packet(64, port=queue // 8, tc=queue % 8, src_port=queue // 8,
                                               pri=queue % 8), cycle)
                behind[queue] = plans[0].serial
                env.ingress.send(plans)
        for cycle, what, queue in events:
            if what != "send":
                env.link.pause(queue // 8, queue % 8, what == "close", max(cycle, env.cycle + 1))
        end = max(cycle for cycle, _, _ in events) + 16
        await env.cycles(max(0, end - env.cycle))

        for queue in queues:
            env.link.pause(queue // 8, queue % 8, False, env.cycle + 1)
        await env.cycles(300)
        for queue in queues:
            env.link.pause(queue // 8, queue % 8, True, env.cycle + 1)
        await env.cycles(20)
        await aged.settle(queues)

        removed = {serial for _, serial, _ in aged.removed}
        for queue, offset in batch:
            head, young = heads[queue], behind[queue]
            trials += 1
            if young in removed:
                problems.append(f"queue {queue}: Y (packet {young}) was removed, with its head X released "
                                f"{offset} cycles after X's last beat")
            aged_by = bounds.aged_by(aged.first_beat[head] + DECISION_CYCLES, queue % 8)
            left = [cycle for cycle, _, serial in counted.starts.get(queue, []) if serial == head]
            if head in removed:
                outcomes["aged before the pick"] += 1
            elif not left:
                problems.append(f"queue {queue}: X (packet {head}) neither left nor was aged")
            elif left[0] > aged_by + AGE_REMOVE_CYCLES + PICK_SLACK:
                problems.append(f"queue {queue}: X left normally {left[0] - aged_by} cycles after it had "
                                f"aged, beyond the 512 cycles of its removal")
            elif left[0] > aged_by:
                outcomes["picked after aging"] += 1
            else:
                outcomes["picked before aging"] += 1

    count = await env.apb.read_ok(regs.counter(regs.CNT_AGED))
    env.log.info("DR-3 sweep over %d trials, offsets %d to %d cycles after X's last beat: %s; CNT_AGED %d, "
                 "aged in the model %d", trials, earliest, latest, outcomes, count, env.model.aged)
    if count != env.model.aged:
        problems.append(f"CNT_AGED {count}, the model aged {env.model.aged}")
    for queue in queues:
        env.link.pause(queue // 8, queue % 8, False, env.cycle + 1)
    await env.quiet(queues="all", groups="all")
    problems += aged.problems
    if problems:
        raise ScoreboardError(f"{len(problems)} problems:\n  " + "\n  ".join(problems[:40]))


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def replicas_aged_in_paused_queues(dut):
    """4x100G: multicast packets to ports 0, 1 and 2 from both lanes, with class 2 paused on
    ports 1 (half 1) and 2 (half 0). The replicas of port 0 leave at once, the others age in
    their paused queues, are removed by the block and counted as aged, and every cell is
    freed at its last release."""
    env, multicast = await start_multicast(dut, 763, MODE_4X100G)
    model = env.model
    admission = Admission(env)
    factory = PacketFactory()
    rng = random.Random(763)
    env.egress.set_mode("fast")
    aged_queues = [queue_of(1, 2), queue_of(2, 2)]
    hold_classes(env, [1, 2], classes=[2])
    await admission.apply([(regs.AGE_TICK, AGE_TICK), (regs.age_limit(2), AGE_LIMIT_TICKS)])
    env.ingress.stats.clear()
    plans = []
    for index in range(6):
        plans += delayed(factory.packet(rng.randint(1, 4000), port_mask=0b0111, tc=2, src_port=index % 2 + 2 * rng.randrange(4),
                                        pri=rng.randrange(8)), env.cycle + 40 * index)
    plans += factory.packet(rng.randint(1, 2000), port=1, tc=2, src_port=3, pri=3)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 2_000, "packets sent")

    # Every packet of the paused queues will age; one freed early shows up as an allocation
    waiting = [entry for queue in aged_queues for entry in model.pending[queue]]
    for entry in waiting:
        entry.flushed = True
    await env.cycles(AGE_TICK * AGE_LIMIT_TICKS + 512 * (len(waiting) + 1))
    freed = model.settle_flushes()
    model.aged += len(waiting)
    replicas = sum(isinstance(entry, Replica) for entry in waiting)
    env.log.info("%d packets aged in queues %s, %d of them replicas, %d cells released inside", len(waiting),
                 aged_queues, replicas, freed)
    if not replicas:
        fail_if(["no replica waited in the paused queues"], "replicas aged")
    await multicast.held(queues="all", admission=admission)
    count = await env.apb.read_ok(regs.counter(regs.CNT_AGED))
    if count != model.aged:
        fail_if([f"CNT_AGED {count}, the model aged {model.aged}"], "replicas aged")
    hold_classes(env, [1, 2], on=False, classes=[2])
    await multicast.quiet(admission=admission)
    check_no_ready_low(env, "replicas aged")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def first_beat_fails_while_ending_failed_packet(dut):
    """4x100G, on each lane: a packet fails by a sop inside, and the beat that ends it is a
    single-beat packet whose length needs more cells, so both fail in one cycle. The model sees
    both failures, and every cell comes back."""
    env, multicast, admission, rng = await start(dut, 764, mode=MODE_4X100G)
    factory = PacketFactory()
    planned = {}
    for round_index in range(4):
        for lane in (0, 1):
            src_port = lane + 2 * rng.randrange(4)
            linked = rng.choice((2, 3, 5, 17))
            fields = dict(tc=rng.randrange(7), src_port=src_port, pri=rng.randrange(8))
            if round_index % 2:
                fields["port_mask"] = 0b0110
            else:
                fields["port"] = rng.randrange(4)
            opened = factory.packet(rng.randint(linked * 256 + 1, 9216), **fields)[:linked]
            closer = factory.packet(rng.randint(257, 9216), port=rng.randrange(4), tc=7, src_port=src_port,
                                    pri=7, beats=1)
            planned[opened[0].serial] = ("sop inside", closer[0].serial)
            planned[closer[0].serial] = ("early eop", None)
            await env.wait_until(env.ingress.idle, 2_000, "previous packets sent")
            env.ingress.send(opened + closer)
    await env.wait_until(env.ingress.idle, 2_000, "packets sent")
    await env.cycles(16)
    check_events(env, planned, "first beat failing while it ends a failed packet")
    await conservation(env, admission, multicast)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def storm_port_leaves_multicast_mask_4x100g(dut):
    """4x100G: multicast packets from both lanes to class 3, whose queue on port 0 is in a
    pause storm. Port 0 leaves each mask, the packet keeps its other replicas, and the storm
    queue counts a storm drop for each, as does CNT_WD_DROP."""
    env = LtmEnv(dut, seed=765, max_cycles=150_000)
    Multicast(env)
    admission = await bring_up(env, MODE_4X100G)
    reads = DirectReads(env)
    pins = PinLog(env, reads.hooks)
    counters = QueueCounters(env)
    freed = FreedEarly(env)
    factory = PacketFactory()
    port, tc = 0, 3
    storm_queue = queue_of(port, tc)
    timeout, restore = 1_000, 200
    await admission.apply([(regs.lossless(port), 1 << tc)])
    await set_watchdog(env, admission, counters, timeout, restore)
    await enable_storm_irq(env)
    env.egress.set_mode("fast")
    problems = []

    # Storm on queue 3 of port 0
    env.link.pause(port, tc, True, env.cycle)
    await env.cycles(8)
    freed.queues.add(storm_queue)
    raised = env.cycle
    for index in range(4):
        env.ingress.send(factory.packet(600, port=port, tc=tc, src_port=6 + index % 2, pri=1))
    await env.wait_until(lambda: pins.rises_after(raised), timeout + 400, "irq from the storm")
    counters.storm_begins(storm_queue)
    await poll(env, lambda: env.apb.read_ok(regs.queue_stats(storm_queue)[0]), lambda packets: packets == 0,
               5_000, f"queue {storm_queue} flushed by the watchdog")
    await env.cycles(200)
    free_queue(env.model, storm_queue)
    freed.queues.discard(storm_queue)

    # Masks with the storm port from each lane
    masks = [0b0111, 0b1111, 0b1101, 0b0011, 0b1011, 0b0111, 0b1111, 0b1101]
    kept = {queue_of(p, tc): 0 for p in range(1, 4)}
    for index, mask in enumerate(masks):
        env.ingress.send(factory.packet(300 + 500 * index, port_mask=mask, tc=tc, src_port=4 + index % 2, pri=0))
        await env.wait_until(env.ingress.idle, 2_000, "packet sent")
        await env.cycles(40)
        for p in range(1, 4):
            if (mask >> p) & 1:
                kept[queue_of(p, tc)] += 1
    await env.cycles(500)
    if counters.wd_drops != len(masks):
        problems.append(f"model: {counters.wd_drops} watchdog drops, the masks give {len(masks)}")
    for queue, count in kept.items():
        seen = await counters.read(queue, Q_ENQ_PKTS)
        if seen != count:
            problems.append(f"Q_ENQ_PKTS{queue} is {seen}, the masks give {count} replicas")
    seen = await counters.read(storm_queue, Q_DROP_STORM)
    if seen != 4 + len(masks):
        problems.append(f"Q_DROP_STORM{storm_queue} is {seen}, the case gives {4 + len(masks)}")

    await clear_pause(env, pins, port, tc)
    await env.cycles(restore + 16)
    counters.storm_ends(storm_queue)
    try:
        await admission.quiet(queues="all", groups="all")
    except ScoreboardError as error:
        problems.append(str(error))
    await counters.check(problems)
    fail_if(problems, "storm port in a multicast mask")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def lossless_failures_among_departures(dut):
    """4x100G, on each lane: a lossless group with a shared limit of a few cells and 400 cells
    of headroom queues packets to held ports 0 and 1. The ports are then let go, and while the
    group's cells depart a packet of it, 4 to 36 cells long, fails at its last beat. The model sees every
    failure, the counters match at the quiet points, and every cell comes back."""
    env, multicast, admission, rng = await start(dut, 766, mode=MODE_4X100G)
    env.egress.release_delay = (1, 6)
    factory = PacketFactory()
    pri, tc = 4, 3
    settings = [(regs.INGRESS_POOL, 1000)]
    for src_port in (2, 3):
        group = group_of(src_port, pri)
        settings += [(regs.lossless(src_port), 1 << pri), (regs.g_alpha(group), 0), (regs.g_headroom(group), 400)]
    await admission.apply(settings)
    await admission.commit()
    problems = []
    failed = []
    for index in range(24):
        src_port = 2 + index % 2
        env.egress.set_mode("hold", [0, 1])
        plans = []
        for _ in range(12):
            plans += factory.packet(rng.randint(257, 2048), port=0, tc=tc, src_port=src_port, pri=pri)
            plans += factory.packet(rng.randint(1, 1024), port=1, tc=rng.randrange(8), src_port=src_port, pri=pri)
        env.ingress.send(plans)
        await env.wait_until(env.ingress.idle, 3_000, "packets of the group sent")
        await env.cycles(8)

        # Its cells depart while the failing packet comes in
        env.egress.set_mode("fast", [0, 1])
        length = (9216, 2048, 1024)[index // 2 % 3]
        failing = factory.packet(length, port=0, tc=tc, src_port=src_port, pri=pri, beats=-(-length // 256) - 1)
        start_cycle = env.cycle + 2 + index % 4
        failing = [replace(plan, not_before=start_cycle + 2 * beat) for beat, plan in enumerate(failing)]
        env.ingress.send(failing)
        env.ingress.send(factory.packet(64, port=0, tc=tc, src_port=src_port, pri=pri))
        failed.append(failing[0].serial)
        await env.wait_until(env.ingress.idle, 3_000, "failing packet sent")
        if index % 4 == 3:
            await admission.quiet(queues="all", groups="all")
    for serial in failed:
        beats = [entry for entry in env.scoreboard.beat_log if entry[1].serial == serial]
        if Event.ADMIT not in beats[0][3] or Event.CELL_COUNT not in beats[-1][3]:
            problems.append(f"packet {serial}: the model gave {[entry[3] for entry in beats]}, the case needs "
                            f"an admission and a cell count failure at the last beat")
    fail_if(problems, "stimulus")
    await conservation(env, admission, multicast)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def id_list_short_for_lossless_group(dut):
    """8x50G with every port paused and the id partition broken on purpose: a lossless group on
    each lane has 64 ids of id headroom beside an MC_ID_POOL of every id. Lossy broadcasts take
    every id, and a broadcast of each lossless group then fits its id headroom but finds no
    free id in the block, so it is a multicast drop as the model says."""
    env, multicast = await start_multicast(dut, 767, MODE_8X50G, max_cycles=120_000)
    model = env.model
    admission = Admission(env)
    factory = PacketFactory()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    lossless_pri = 3
    lossless_sources = (2, 3)
    settings = []
    for src_port in lossless_sources:
        settings += [(regs.lossless(src_port), 1 << lossless_pri),
                     (regs.g_mc_ids(group_of(src_port, lossless_pri)), regs.g_mc_ids_value(num_replicas(env.num_cells), 64))]
    await admission.apply(settings)
    await admission.commit()
    hold_classes(env, range(NUM_PORTS))
    await env.cycles(4)
    total_ids = num_replicas(env.num_cells)
    env.ingress.send(broadcasts(factory, total_ids // NUM_PORTS))
    await env.wait_until(env.ingress.idle, total_ids // NUM_PORTS + 2_000, "broadcasts sent")
    await env.cycles(8)
    problems = []
    used = await ids_used(env)
    if used != total_ids or model.events[Event.MCAST]:
        problems.append(f"MC_IDS_USED {used} with {model.events[Event.MCAST]} multicast drops in the model, "
                        f"the case needs all {total_ids} ids taken")

    plans = []
    for src_port in lossless_sources:
        plans += factory.packet(64, port_mask=0xFF, tc=2, src_port=src_port, pri=lossless_pri)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 200, "lossless broadcasts sent")
    await env.cycles(8)
    drops = await env.apb.read_ok(regs.counter(Event.MCAST))
    env.log.info("lossless broadcasts with no free id: CNT_MCAST %d, the model drops %d", drops,
                 model.events[Event.MCAST])
    if model.events[Event.MCAST] != 2:
        problems.append(f"the model drops {model.events[Event.MCAST]} of the two lossless broadcasts, expected both")
    if drops != model.events[Event.MCAST]:
        problems.append(f"CNT_MCAST {drops}, the model drops {model.events[Event.MCAST]}")
    fail_if(problems, "id list short")

    hold_classes(env, range(NUM_PORTS), on=False)
    await multicast.quiet(admission=admission, limit=40_000)
    used = await ids_used(env)
    if used:
        fail_if([f"MC_IDS_USED {used} after every replica left"], "id list short")
