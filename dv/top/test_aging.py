"""Head-of-queue aging: settings through commit, the removal bounds, DR-3, aging beside a
line-rate class, multi-cell heads, aging and flush together, and pointer conservation."""
import random

import cocotb

from ltm_env import regs
from ltm_env.egress import FRAME_OVERHEAD_BYTES
from ltm_env.env import LtmEnv
from ltm_env.maintenance import free_queue, start_flush, wait_flush_done
from ltm_env.params import NUM_CLASSES, Mode, line_rate_bytes_per_cycle, ports_of_mode, queue_of
from ltm_env.sched_model import AGE_REMOVE_CYCLES, AgedHeads, AgingBounds, QueueBytes, SchedSettings, age_out
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.traffic import PacketFactory, delayed

# Cycles from an accepted first beat to the packet's decision, and an APB poll's own delay
DECISION_CYCLES = 4
POLL_SLACK = 16
# Cycles from a pick to the packet's first cell
PICK_SLACK = 16
RATE_KEPT = 0.98


async def set_aging(env, settings, tick, limits, commit=True):
    await settings.age_tick(tick)
    for tc, limit in limits.items():
        await settings.age_limit(tc, limit)
    if commit:
        await settings.commit()


async def read_aged(env):
    return await env.apb.read_ok(regs.counter(regs.CNT_AGED))


async def poll_removals(env, queue, count, limit):
    """Cycle of every drop of Q_PACKETS of a queue, until it has dropped by count; each entry
    is (last read that still counted the packet, first read that did not). CNT_AGED is read
    along, and its changes are returned as (cycle, value)."""
    address = regs.queue_stats(queue)[0]
    last = await env.apb.read_ok(address)
    aged = [(env.cycle, await read_aged(env))]
    seen_at = env.cycle
    removals = []
    deadline = env.cycle + limit
    while len(removals) < count and env.cycle <= deadline:
        value = await env.apb.read_ok(address)
        now = env.cycle
        for _ in range(last - value):
            removals.append((seen_at, now))
        last = value
        seen_at = now
        counted = await read_aged(env)
        if counted != aged[-1][1]:
            aged.append((env.cycle, counted))
    return removals, aged


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def aging_settings_through_commit(dut):
    """AGE_TICK and AGE_LIMIT take their ranges, read back their shadow copy, and act only
    after COMMIT: packets of a paused queue older than the shadow limit stay until the
    commit, and then go within the limit plus 512 cycles."""
    env = LtmEnv(dut, seed=331, max_cycles=60_000)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(Mode.M2X100G)
    env.egress.set_mode("fast")
    problems = []

    # Ranges and shadow read-back
    for addr, value, refused in ((regs.AGE_TICK, 63, True), (regs.AGE_TICK, 65_536, True),
                                 (regs.age_limit(3), 32_768, True), (regs.AGE_TICK, 64, False),
                                 (regs.age_limit(3), 20, False)):
        await settings.write(addr, value, refused)
    for addr, value in ((regs.AGE_TICK, 64), (regs.age_limit(3), 20)):
        seen = await env.apb.read_ok(addr)
        if seen != value:
            problems.append(f"register 0x{addr:04x} reads {seen} after a write of {value}")

    bounds = AgingBounds(64, {3: 20})
    aged = AgedHeads(env, bounds)
    port, tc = 0, 3
    queue = queue_of(port, tc)
    env.link.pause(port, tc, True, env.cycle)
    await env.cycles(4)
    factory = PacketFactory()
    for length in (64, 3000):
        env.ingress.send(factory.packet(length, port=port, tc=tc, src_port=1, pri=3))
    await env.wait_until(env.ingress.idle, 1_000, "packets sent")

    # Live limit still 0: nothing goes however old
    await env.cycles(21 * 64 + AGE_REMOVE_CYCLES + 400)
    packets = await env.apb.read_ok(regs.queue_stats(queue)[0])
    if packets != 2:
        problems.append(f"queue {queue} holds {packets} packets before the commit, expected 2 with the "
                        f"live AGE_LIMIT still 0")

    committed = await settings.commit()
    removals, counts = await poll_removals(env, queue, packets, 21 * 64 + 2 * AGE_REMOVE_CYCLES + 400)
    if len(removals) < packets:
        problems.append(f"queue {queue}: {len(removals)} of {packets} packets removed after the commit")
    latest = committed + 21 * 64 + 2 * AGE_REMOVE_CYCLES + POLL_SLACK
    if removals and removals[-1][1] > latest:
        problems.append(f"the second packet went {removals[-1][1] - committed} cycles after the commit, "
                        f"expected within {latest - committed}")
    await aged.settle([queue])
    count = await read_aged(env)
    env.log.info("aging through commit: removals %s cycles after the commit, CNT_AGED %d (changes %s)",
                 [(first - committed, last - committed) for first, last in removals], count,
                 [(cycle - committed, value) for cycle, value in counts])
    env.link.pause(port, tc, False, env.cycle)
    await env.quiet(queues="all", groups="all")
    problems += aged.problems
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def aging_bounds_on_paused_queue(dut):
    """Single-cell packets of a paused queue, queued at different times, are removed no earlier
    than AGE_LIMIT x AGE_TICK cycles after they were queued and no later than 512 cycles
    after they aged or became the head, and each is counted."""
    env = LtmEnv(dut, seed=332, max_cycles=60_000)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(Mode.M2X100G)
    env.egress.set_mode("fast")
    tick, limit = 64, 10
    port, tc = 1, 5
    queue = queue_of(port, tc)
    bounds = AgingBounds(tick, {tc: limit})
    aged = AgedHeads(env, bounds)
    await set_aging(env, settings, tick, {tc: limit})
    env.link.pause(port, tc, True, env.cycle)
    await env.cycles(4)

    # Other traffic on both ports meanwhile
    factory = PacketFactory()
    source = PacedSource(env, seed=332, factory=factory)
    source.add(0, 2, rate=0.1, cap=64, lengths=(64, 9216), src_port=2, pri=2)
    source.add(1, 0, rate=0.1, cap=64, lengths=(64, 1500), src_port=3, pri=0)
    env.ingress.source = source
    start = env.cycle + 20
    offsets = [0, 40, 300, 700, 710]
    serials = []
    for offset in offsets:
        plans = delayed(factory.packet(64, port=port, tc=tc, src_port=5, pri=5), start + offset)
        serials.append(plans[0].serial)
        env.ingress.send(plans)
    # Polling starts before the first packet may age, while the others are still to come
    await env.wait_until(lambda: serials[0] in aged.last_beat, 2_000, "first aging packet sent")
    removals, counts = await poll_removals(env, queue, len(offsets),
                                           (limit + 1) * tick + 6 * AGE_REMOVE_CYCLES + 2_000)
    source.stopped = True

    problems = []
    figures = []
    if len(removals) < len(offsets):
        problems.append(f"queue {queue}: {len(removals)} of {len(offsets)} packets removed by cycle {env.cycle}")
    previous = 0
    for serial, (before, after) in zip(serials, removals):
        queued = aged.last_beat[serial]
        decision = aged.first_beat[serial] + DECISION_CYCLES
        earliest = bounds.earliest(queued, tc)
        latest = bounds.removed_by(decision, tc, previous) + POLL_SLACK
        figures.append(f"packet {serial} queued at {queued}, removed between {before - queued} and "
                       f"{after - queued} cycles later (allowed {earliest - queued} to {latest - queued})")
        if after < earliest:
            problems.append(f"packet {serial} removed by cycle {after}, before {earliest}")
        if before > latest:
            problems.append(f"packet {serial} still queued at cycle {before}, after {latest}")
        previous = after
    count = await read_aged(env)
    env.log.info("aging on paused queue %d, AGE_TICK %d, AGE_LIMIT %d: %s; CNT_AGED %d, its changes (cycle, "
                 "value) %s", queue, tick, limit, "; ".join(figures), count, counts)
    if count != len(removals):
        problems.append(f"CNT_AGED is {count}, expected {len(removals)}")
    await aged.settle([queue])
    env.link.pause(port, tc, False, env.cycle)
    await env.quiet(queues="all", groups="all")
    problems += aged.problems
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def dr3_pick_while_head_ages_2x100g(dut):
    """DR-3 in 2x100G. In each of the 16 queues a head X is queued, and a young packet Y is
    queued behind it just before the queue's class is released for two slots of its port, at
    an offset that sweeps from before X may age to after it must have been removed. X leaves
    or is aged, never both, and Y always leaves normally."""
    mode = Mode.M2X100G
    env = LtmEnv(dut, seed=333, max_cycles=100_000)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 8)
    tick, limit = 64, 12
    classes = range(NUM_CLASSES)
    bounds = AgingBounds(tick, {tc: limit for tc in classes})
    counted = QueueBytes(env)
    aged = AgedHeads(env, bounds)
    await set_aging(env, settings, tick, {tc: limit for tc in classes})
    queues = [queue_of(port, tc) for port in range(2) for tc in classes]
    for queue in queues:
        env.link.pause(queue // 8, queue % 8, True, env.cycle)
    await env.cycles(8)

    # Offsets from X's last beat: the pick comes before X may age, while it may or must have
    # aged, and after it must have been removed
    earliest = limit * tick - 8
    latest = (limit + 1) * tick + DECISION_CYCLES + AGE_REMOVE_CYCLES + 8
    offsets = list(range(earliest, latest, 2))
    random.Random(333).shuffle(offsets)
    window = 2 * ports_of_mode(mode)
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
            events.append((opens + window, "close", queue))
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

        # Every Y must still wait or have left; release all and let them go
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

    count = await read_aged(env)
    env.log.info("DR-3 sweep over %d trials, release offsets %d to %d cycles after X's last beat, AGE_TICK "
                 "%d, AGE_LIMIT %d: %s; CNT_AGED %d, aged in the model %d", trials, earliest, latest, tick,
                 limit, outcomes, count, env.model.aged)
    for queue in queues:
        env.link.pause(queue // 8, queue % 8, False, env.cycle + 1)
    await env.quiet(queues="all", groups="all")
    problems += aged.problems
    if problems:
        raise ScoreboardError(f"{len(problems)} problems:\n  " + "\n  ".join(problems[:40]))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def aging_beside_line_rate_class(dut):
    """Port 0 of 2x100G sends 64-byte packets of class 0 at line rate while jumbo packets of
    paused class 5 age out one after another and are freed inside. Class 0 keeps its rate."""
    mode = Mode.M2X100G
    env = LtmEnv(dut, seed=334, max_cycles=80_000)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    tick, limit = 64, 4
    bounds = AgingBounds(tick, {5: limit})
    aged = AgedHeads(env, bounds)
    await set_aging(env, settings, tick, {5: limit})
    env.egress.set_mode("line", [0, 1])
    env.egress.release_delay = (1, 16)
    env.link.pause(0, 5, True, env.cycle)
    await env.cycles(8)

    source = PacedSource(env)
    source.add(0, 0, rate=0.45, cap=64, lengths=(64, 64), src_port=1, pri=0)
    source.add(1, 2, rate=0.1, cap=64, lengths=(1500, 1500), src_port=5, pri=3)
    env.ingress.source = source
    await env.cycles(2_000)
    port = env.egress.ports[0]
    line_packets = line_rate_bytes_per_cycle(mode) / (64 + FRAME_OVERHEAD_BYTES)

    async def window(cycles):
        start_cycle, start_cells = env.cycle, port.emitted
        await env.cycles(cycles)
        return (port.emitted - start_cells) / (env.cycle - start_cycle)

    before = await window(3_000)
    jumbos = source.add(0, 5, rate=0.25, cap=400, lengths=(9216, 9216), src_port=2, pri=5)
    await env.cycles(1_000)
    count_before = len(aged.removed)
    during = await window(6_000)
    jumbos.enabled = False
    await env.cycles((limit + 1) * tick + 2 * AGE_REMOVE_CYCLES)
    source.stopped = True
    await aged.settle([queue_of(0, 5)])
    removed = len(aged.removed) - count_before
    count = await read_aged(env)
    env.log.info("class 0 of 64-byte packets: %.4f packets per cycle before aging, %.4f while %d jumbo "
                 "packets of class 5 aged out (line rate %.4f); CNT_AGED %d", before, during, removed,
                 line_packets, count)
    env.link.pause(0, 5, False, env.cycle)
    await env.quiet(queues="all", groups="all")
    problems = list(aged.problems)
    if removed < 10:
        problems.append(f"only {removed} jumbo packets aged out during the window")
    if before < RATE_KEPT * line_packets:
        problems.append(f"class 0 ran at {before:.4f} packets per cycle before aging, below line rate "
                        f"{line_packets:.4f}")
    if during < RATE_KEPT * before:
        problems.append(f"class 0 fell from {before:.4f} to {during:.4f} packets per cycle while class 5 aged")
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def aging_multi_cell_heads(dut):
    """Paused queues of 4x50G hold packets of 1 to 36 cells that age out while the other
    ports carry traffic. Every cell comes back through the internal release: at quiet points
    before and after, FREE_CELLS, the queue and group statistics and CNT_AGED match the model."""
    mode = Mode.M4X50G
    env = LtmEnv(dut, seed=335, max_cycles=80_000)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 24)
    tick, limit = 512, 6
    aging_classes = {2: limit, 7: limit + 2}
    bounds = AgingBounds(tick, aging_classes)
    aged = AgedHeads(env, bounds)
    await set_aging(env, settings, tick, aging_classes)
    aging_queues = [queue_of(port, tc) for port in (1, 3) for tc in aging_classes]
    for queue in aging_queues:
        env.link.pause(queue // 8, queue % 8, True, env.cycle)
    await env.cycles(8)

    rng = random.Random(335)
    factory = PacketFactory()
    per_queue = 6
    for round_index in range(2):
        plans = []
        for index in range(per_queue):
            for queue in aging_queues:
                length = rng.choice([9216, 9216, rng.randint(257, 9215), rng.randint(1, 256)])
                plans += factory.packet(length, port=queue // 8, tc=queue % 8, src_port=queue // 8 + 2,
                                        pri=queue % 8)
            # Traffic of the other ports, released while the aged cells are freed
            for port in (0, 2):
                plans += factory.packet(rng.randint(64, 9216), port=port, tc=rng.randrange(8),
                                        src_port=port, pri=rng.randrange(8))
        env.ingress.send(plans)

        # Queued and counted before any packet may age
        await env.quiet(drain=False, queues=aging_queues, groups="touched")
        queued = sum(env.model.unpopped(queue) for queue in aging_queues)
        for _ in range(per_queue):
            for port in (0, 2):
                env.ingress.send(factory.packet(rng.randint(64, 9216), port=port, tc=rng.randrange(8),
                                                src_port=port, pri=rng.randrange(8)))
        wait = (max(aging_classes.values()) + 1) * tick + per_queue * AGE_REMOVE_CYCLES
        await env.cycles(wait)
        await aged.settle(aging_queues)
        left = [env.model.unpopped(queue) for queue in aging_queues]
        env.log.info("round %d: %d packets queued in %s, %d removed by aging so far, %s left after %d cycles",
                     round_index, queued, aging_queues, len(aged.removed), left, wait)
        if any(left):
            aged.problems.append(f"round {round_index}: packets still queued {left} after {wait} cycles")
        await env.quiet(drain=False, queues=aging_queues, groups="touched")

    for queue in aging_queues:
        env.link.pause(queue // 8, queue % 8, False, env.cycle)
    await env.quiet(queues="all", groups="all")
    count = await read_aged(env)
    env.log.info("multi-cell aging: %d packets aged, CNT_AGED %d", len(aged.removed), count)
    if aged.problems:
        raise ScoreboardError("\n  ".join(aged.problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def aging_all_classes_of_a_port_8x25g(dut):
    """All eight classes of one 8x25G port, paused, each hold a packet queued within a few
    cycles. They age together and share the port's maintenance pops, one in eight of its
    slots, so they go 64 cycles apart: all within 512 cycles plus seven such spacings after
    they aged, and none before AGE_LIMIT x AGE_TICK cycles."""
    mode = Mode.M8X25G
    env = LtmEnv(dut, seed=336, max_cycles=60_000)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    env.egress.set_mode("fast")
    tick, limit = 64, 8
    port = 3
    bounds = AgingBounds(tick, {tc: limit for tc in range(NUM_CLASSES)})
    aged = AgedHeads(env, bounds)
    await set_aging(env, settings, tick, {tc: limit for tc in range(NUM_CLASSES)})
    for tc in range(NUM_CLASSES):
        env.link.pause(port, tc, True, env.cycle)
    await env.cycles(8)
    factory = PacketFactory()
    serials = []
    for tc in range(NUM_CLASSES):
        plans = factory.packet(64 + 300 * tc, port=port, tc=tc, src_port=tc, pri=tc)
        serials.append(plans[0].serial)
        env.ingress.send(plans)
    await env.wait_until(lambda: serials[0] in aged.last_beat, 200, "first packet sent")

    # CNT_AGED polled until all eight are counted
    pop_spacing = 8 * ports_of_mode(mode)
    counts = [(env.cycle, await read_aged(env))]
    deadline = env.cycle + (limit + 1) * tick + AGE_REMOVE_CYCLES + 8 * pop_spacing + 1_000
    while counts[-1][1] < NUM_CLASSES and env.cycle < deadline:
        value = await read_aged(env)
        if value != counts[-1][1]:
            counts.append((env.cycle, value))
    first_queued = min(aged.last_beat[serial] for serial in serials)
    last_aged = max(bounds.aged_by(aged.first_beat[serial] + DECISION_CYCLES, 0) for serial in serials)
    latest = last_aged + AGE_REMOVE_CYCLES + (NUM_CLASSES - 1) * pop_spacing + POLL_SLACK
    problems = []
    if counts[-1][1] != NUM_CLASSES:
        problems.append(f"CNT_AGED reached {counts[-1][1]} of {NUM_CLASSES} by cycle {env.cycle}")
    if counts[1:] and counts[1][0] < first_queued + limit * tick:
        problems.append(f"the first packet was counted at cycle {counts[1][0]}, before {first_queued + limit * tick}")
    if counts[-1][0] > latest:
        problems.append(f"the last packet was counted at cycle {counts[-1][0]}, after {latest}")
    env.log.info("eight classes of port %d aging together, AGE_TICK %d, AGE_LIMIT %d: CNT_AGED changes (cycles "
                 "after the first packet was queued, value) %s, allowed from %d to %d", port, tick, limit,
                 [(cycle - first_queued, value) for cycle, value in counts], limit * tick, latest - first_queued)
    await aged.settle([queue_of(port, tc) for tc in range(NUM_CLASSES)])
    for tc in range(NUM_CLASSES):
        env.link.pause(port, tc, False, env.cycle)
    await env.quiet(queues="all", groups="all")
    problems += aged.problems
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def aging_meets_flush_of_its_queue(dut):
    """A paused queue of 2x100G holds jumbo packets that age out one after another, and the
    queue is flushed while they do. Aging and the flush share the maintenance path: every
    packet is either aged or flushed, exactly once, and no cell is lost or freed twice."""
    mode = Mode.M2X100G
    env = LtmEnv(dut, seed=337, max_cycles=60_000)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    env.egress.set_mode("fast")
    # The last packet is queued before the first may age
    tick, limit = 64, 16
    port, tc = 1, 4
    queue = queue_of(port, tc)
    await set_aging(env, settings, tick, {tc: limit})
    env.link.pause(port, tc, True, env.cycle)
    await env.cycles(8)
    factory = PacketFactory()
    count = 20
    sent = env.cycle
    for _ in range(count):
        env.ingress.send(factory.packet(9216, port=port, tc=tc, src_port=2, pri=4))
    await env.wait_until(env.ingress.idle, 2_000, "jumbo packets sent")

    # Freed cells are not taken again until the packets are settled in the model
    env.ingress.alloc_enabled = False
    await env.cycles(sent + (limit + 1) * tick + 400 - env.cycle)
    before_flush = await read_aged(env)
    await start_flush(env, queue)
    await wait_flush_done(env, queue, 20_000)
    aged = await read_aged(env)
    packets = await env.apb.read_ok(regs.queue_stats(queue)[0])
    problems = []
    if packets:
        problems.append(f"queue {queue} holds {packets} packets after its flush")
    if not 0 < before_flush <= aged <= count:
        problems.append(f"CNT_AGED {before_flush} before the flush and {aged} after it, expected some of the "
                        f"{count} packets aged before the flush and none beyond them")
    for _ in range(min(aged, count)):
        age_out(env.model, env.model.pending[queue][0])
    flushed = free_queue(env.model, queue)
    env.log.info("aging meets flush on queue %d: %d packets aged before the flush write, %d in all, %d flushed",
                 queue, before_flush, aged, flushed)
    env.ingress.alloc_enabled = True
    env.link.pause(port, tc, False, env.cycle)
    await env.quiet(queues="all", groups="all")
    if problems:
        raise ScoreboardError("\n  ".join(problems))
