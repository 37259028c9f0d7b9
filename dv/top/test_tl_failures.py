"""Packets that fail in the enqueue stream on the two-lane build, on each lane and for each half's walker."""
import os
import random

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.model import WRONG_LANE
from ltm_env.multicast import Multicast
from ltm_env.params import MODE_4X100G, MODE_8X50G, Event, half_of_port, queue_of
from ltm_env.scoreboard import FREE_SETTLE_CYCLES, ScoreboardError
from ltm_env.thresholds import Admission, fail_if, hold_classes
from ltm_env.traffic import PacketFactory, delayed, on_lane
from ltm_env.two_lane import BuildError

# SEED of the make run moves every case's seed, and the default keeps the fixed ones
SEED_OFFSET = (int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1) * 1000

# Ports of each half in 8x50G
HALF_PORTS = {0: (0, 2, 4, 6), 1: (1, 3, 5, 7)}
# Linked cells of a failed packet, two at least
LINKED = (2, 3, 5, 17, 35, 36)
KINDS = ("sop inside", "wrong-lane sop inside", "early eop", "missing eop")
ALL_HALVES_MASKS = (0x03, 0x0C, 0x30, 0xC0, 0x81, 0x3C, 0xFF)
ONE_HALF_MASKS = {0: (0x05, 0x50, 0x44), 1: (0x0A, 0xA0, 0x22)}
SWEEP_MARGIN = 256


def sources(lane):
    return [port for port in range(8) if port % 2 == lane]


def failing(factory, kind, linked, length, lane, **fields):
    """Beats of a packet that fails with exactly linked cells, followed by what fails it.

    The fields name the failing packet's port or mask, class and source. A sop inside is
    made by the first beat of a good packet on the same lane, or of a wrong-lane packet."""
    src_port = fields["src_port"]
    if kind in ("sop inside", "wrong-lane sop inside"):
        plans = factory.packet(length, **fields)[:linked]
        if kind == "sop inside":
            plans += factory.packet(64, port=half_of_port(src_port), tc=7, src_port=src_port, pri=7)
        else:
            plans += on_lane(factory.packet(300, port=1, tc=7, src_port=src_port ^ 1, pri=7), lane)
        return plans
    if kind == "early eop":
        return factory.packet(length, beats=linked, **fields)
    # The linked-th beat is the last one of the length and carries no eop, and the beat after it is an orphan
    return factory.packet((linked - 1) * 256 + 100, beats=linked + 1, eop_at=linked, **fields)


def linked_for(kind, linked):
    """A packet that fails by a sop inside or an early eop is at most 36 cells long and
    fails before its last cell, so it links 35 at most."""
    return linked if kind == "missing eop" else min(linked, 35)


def length_for(kind, linked, rng):
    """A length needing more cells than the linked ones, where the kind needs that."""
    if kind in ("sop inside", "wrong-lane sop inside", "early eop"):
        return rng.randint(linked * 256 + 1, 9216)
    return (linked - 1) * 256 + 100


def expected_events(kind):
    if kind == "sop inside":
        return [Event.SOP_INSIDE]
    if kind == "wrong-lane sop inside":
        return [Event.SOP_INSIDE, WRONG_LANE]
    if kind == "early eop":
        return [Event.CELL_COUNT]
    return [Event.CELL_COUNT, Event.NO_SOP]


def background(factory, rng, lane, count, multicast=False):
    """Good packets on one lane to ports of both halves."""
    plans = []
    for _ in range(count):
        src_port = rng.choice(sources(lane))
        if multicast and rng.random() < 0.3:
            plans += factory.packet(rng.randint(1, 3000), port_mask=rng.choice(ALL_HALVES_MASKS), tc=rng.randrange(7),
                                    src_port=src_port, pri=rng.randrange(8))
        else:
            plans += factory.packet(rng.randint(1, 4000), port=rng.randrange(8), tc=rng.randrange(7),
                                    src_port=src_port, pri=rng.randrange(8))
    return plans


async def start(dut, seed, mode=MODE_8X50G):
    env = LtmEnv(dut, seed=seed + SEED_OFFSET, max_cycles=400_000)
    if env.lanes != 2:
        raise BuildError(f"the top has {env.lanes} enqueue lane(s); this module needs the two-lane build")
    multicast = Multicast(env)
    await env.start_and_init()
    env.scoreboard.keep_logs = True
    await env.bring_up(mode)
    admission = Admission(env)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 24)
    env.egress.release_lanes = "random"
    await env.cycles(8)
    return env, multicast, admission, random.Random(seed + SEED_OFFSET)


def check_events(env, planned, what):
    """Each planned failure seen by the model with the events of its kind, in its beats and
    those of the packet that ends it."""
    problems = []
    by_serial = {}
    for _, plan, _, events in env.scoreboard.beat_log:
        by_serial.setdefault(plan.serial, []).extend(events)
    for serial, (kind, closer) in planned.items():
        seen = by_serial.get(serial, []) + (by_serial.get(closer, []) if closer else [])
        for event in expected_events(kind):
            if event not in seen:
                problems.append(f"packet {serial} ({kind}): the model saw {[str(e) for e in seen]}, "
                                f"without {event}")
    fail_if(problems, f"{what}: stimulus")


async def conservation(env, admission, multicast):
    """Drained quiet point, the ingress side's addresses given back in a discarded packet,
    and FREE_CELLS at the pool size. Then every address is taken from both allocation
    streams: the pool must hand out NUM_CELLS distinct addresses and stop. The case ends
    there, holding them all."""
    await multicast.quiet(admission=admission)
    ingress = env.ingress
    model = env.model
    factory = PacketFactory()
    factory.serial = 1_000_000
    ingress.alloc_enabled = False
    await env.cycles(4)
    held = len(ingress.held)
    if held:
        ingress.send(factory.packet(held * 256, port=0, tc=0, src_port=0, pri=0, discard=1))
        await env.wait_until(ingress.idle, 1_000, "held addresses returned")
    free = await env.apb.read_ok(regs.FREE_CELLS)
    deadline = env.cycle + FREE_SETTLE_CYCLES
    while free != env.num_cells and env.cycle < deadline:
        free = await env.apb.read_ok(regs.FREE_CELLS)
    if free != env.num_cells or model.expected_free() != env.num_cells:
        raise ScoreboardError(f"FREE_CELLS {free} with every address returned, the model holds "
                              f"{env.num_cells - model.expected_free()}, pool size {env.num_cells}")
    await env.scoreboard.check_quiet()

    problems = []
    ingress.max_hold = env.num_cells
    ingress.alloc_enabled = True
    await env.wait_until(lambda: len(ingress.held) == env.num_cells, env.num_cells + SWEEP_MARGIN,
                         f"all {env.num_cells} addresses handed out")
    await env.cycles(16)
    ingress.alloc_enabled = False
    taken = list(ingress.held)
    if len(taken) != env.num_cells or len(set(taken)) != len(taken):
        problems.append(f"{len(taken)} addresses handed out, {len(set(taken))} of them distinct")
    free = await env.apb.read_ok(regs.FREE_CELLS)
    if free != 0:
        problems.append(f"FREE_CELLS {free} with every address held by the ingress side")
    valid = int(env.dut.alloc_valid.value)
    if valid:
        problems.append(f"alloc_valid 0b{valid:02b} with every address held by the ingress side")
    fail_if(problems, f"pool sweep at cycle {env.cycle}")
    env.log.info("conservation: FREE_CELLS %d once the ingress side gave its %d addresses back, then %d "
                 "distinct addresses handed out", env.num_cells, held, len(taken))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def unicast_failures_each_lane(dut):
    """8x50G: unicast packets fail after 2 to 36 linked cells, by a sop inside, a wrong-lane
    first beat, an early eop and a missing eop, to a port of each half from each lane, while
    the other lane carries good traffic to both halves."""
    env, multicast, admission, rng = await start(dut, 701)
    factory = PacketFactory()
    planned = {}
    plans = [[], []]
    index = 0
    for lane in (0, 1):
        for half in (0, 1):
            for kind in KINDS:
                linked = linked_for(kind, LINKED[index % len(LINKED)])
                index += 1
                port = HALF_PORTS[half][rng.randrange(4)]
                beats = failing(factory, kind, linked, length_for(kind, linked, rng), lane, port=port,
                                tc=rng.randrange(7), src_port=rng.choice(sources(lane)), pri=rng.randrange(8))
                serial = beats[0].serial
                closer = beats[linked].serial if "sop inside" in kind else None
                planned[serial] = (kind, closer)
                plans[lane] += background(factory, rng, lane, rng.randint(0, 2)) + beats
                plans[1 - lane] += background(factory, rng, 1 - lane, rng.randint(2, 4))
    env.ingress.send(plans[0])
    env.ingress.send(plans[1])
    await env.wait_until(env.ingress.idle, 60_000, "failures sent")
    check_events(env, planned, "unicast failures")
    await conservation(env, admission, multicast)
    env.log.info("unicast failures: %d failed packets, %d on lane 1", len(planned),
                 sum(1 for serial in planned if env.scoreboard.beat_lanes.get(serial) == 1))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def multicast_failures_both_halves(dut):
    """8x50G: multicast packets whose masks reach both halves fail on each lane after 2 to 36
    linked cells, by every kind of failure, beside masks that reach one half only, with good
    unicast and multicast on the other lane."""
    env, multicast, admission, rng = await start(dut, 702)
    factory = PacketFactory()
    planned = {}
    plans = [[], []]
    index = 0
    for lane in (0, 1):
        for kind in KINDS:
            for mask in (rng.choice(ALL_HALVES_MASKS), rng.choice(ONE_HALF_MASKS[index % 2])):
                linked = linked_for(kind, LINKED[index % len(LINKED)])
                index += 1
                beats = failing(factory, kind, linked, length_for(kind, linked, rng), lane, port_mask=mask,
                                tc=rng.randrange(7), src_port=rng.choice(sources(lane)), pri=rng.randrange(8))
                closer = beats[linked].serial if "sop inside" in kind else None
                planned[beats[0].serial] = (kind, closer)
                plans[lane] += background(factory, rng, lane, rng.randint(0, 2), multicast=True) + beats
                plans[1 - lane] += background(factory, rng, 1 - lane, rng.randint(2, 4), multicast=True)
    env.ingress.send(plans[0])
    env.ingress.send(plans[1])
    await env.wait_until(env.ingress.idle, 60_000, "failures sent")
    check_events(env, planned, "multicast failures")
    failed = env.model.mcast_stats["failed"]
    await conservation(env, admission, multicast)
    if failed != len(planned):
        raise ScoreboardError(f"the model failed {failed} multicast packets, the case fails {len(planned)}")
    env.log.info("multicast failures: %d failed packets, stats %s", len(planned), multicast.stats())


def failing_beat_cycles(env, failures):
    """Cycle of the beat at which each failure took place: the closer's first beat for a sop
    inside, the beat counted as a cell-count error otherwise."""
    cycles = {}
    for cycle, plan, _, events in env.scoreboard.beat_log:
        for serial, closer in failures.items():
            if serial in cycles:
                continue
            if closer is None and plan.serial == serial and Event.CELL_COUNT in events:
                cycles[serial] = cycle
            elif closer is not None and plan.serial == closer and Event.SOP_INSIDE in events:
                cycles[serial] = cycle
    return cycles


def paired(factory, rng, cycle, kind, destinations, linked):
    """A packet on each lane that fails in the same cycle, by a sop inside whose first beats
    wait for that cycle or by early eops of the same beat count whose first beats do.
    Returns the plans of each lane and {failing serial: closer serial or None}."""
    plans = [[], []]
    failures = {}
    for lane, destination in enumerate(destinations):
        fields = dict(destination, tc=rng.randrange(7), src_port=rng.choice(sources(lane)), pri=rng.randrange(8))
        length = rng.randint(linked * 256 + 1, 9216)
        if kind == "sop inside":
            beats = factory.packet(length, **fields)[:linked]
            closer = delayed(factory.packet(64, port=lane, tc=7, src_port=fields["src_port"], pri=7), cycle)
            failures[beats[0].serial] = closer[0].serial
            plans[lane] = beats + closer
        else:
            beats = delayed(factory.packet(length, beats=linked, **fields), cycle)
            failures[beats[0].serial] = None
            plans[lane] = beats
    return plans, failures


# Name, then the destinations of lane 0's and lane 1's packet. The name tells the walkers they go to.
PAIRS = [
    ("same half 0", dict(port=2), dict(port=4)),
    ("same half 1", dict(port=3), dict(port=5)),
    ("own halves", dict(port=2), dict(port=3)),
    ("crossed halves", dict(port=3), dict(port=2)),
    ("multicast, both halves each", dict(port_mask=0x0C), dict(port_mask=0x30)),
    ("multicast and unicast, half 0", dict(port_mask=0x0C), dict(port=4)),
    ("unicast and multicast, half 1", dict(port=5), dict(port_mask=0x30)),
]
BURST_PAIRS = 12
BURST_LINKED = 35


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def two_failures_in_one_cycle(dut):
    """8x50G: a packet on each lane fails in the same cycle, both bound for one half's walker,
    for different halves and crossed, unicast and multicast, by a sop inside and by early eops.
    Then bursts of such pairs of 35 linked cells fill the failed-packet hand-offs."""
    env, multicast, admission, rng = await start(dut, 703)
    factory = PacketFactory()
    failures = {}
    groups = []
    for name, first, second in PAIRS:
        for kind in ("sop inside", "early eop"):
            linked = rng.choice(LINKED[:-1])
            await env.wait_until(env.ingress.idle, 2_000, "previous pair sent")
            plans, pair = paired(factory, rng, env.cycle + linked + 8, kind, (first, second), linked)
            env.ingress.send(plans[0])
            env.ingress.send(plans[1])
            failures.update(pair)
            groups.append((f"{name}, {kind}, {linked} cells", list(pair)))
    for name, first, second in PAIRS[:3]:
        await env.wait_until(env.ingress.idle, 20_000, "previous pairs sent")
        env.ingress.clear_stats()
        start_cycle = env.cycle + BURST_LINKED + 8
        for index in range(BURST_PAIRS):
            plans, pair = paired(factory, rng, start_cycle + index * (BURST_LINKED + 1), "sop inside",
                                 (first, second), BURST_LINKED)
            env.ingress.send(plans[0])
            env.ingress.send(plans[1])
            failures.update(pair)
            groups.append((f"burst {name}, pair {index}", list(pair)))
        await env.wait_until(env.ingress.idle, 20_000, "burst sent")
        env.log.info("burst %s: enq_ready low in %d of %d cycles", name, env.ingress.stats.ready_low,
                     env.ingress.stats.cycles)
    cycles = failing_beat_cycles(env, failures)
    problems = []
    for name, serials in groups:
        seen = [cycles.get(serial) for serial in serials]
        if None in seen or seen[0] != seen[1]:
            problems.append(f"{name}: packets {serials} failed in cycles {seen}, the case needs one cycle")
    fail_if(problems, "stimulus")
    await conservation(env, admission, multicast)
    env.log.info("two failures in one cycle: %d pairs", len(groups))


# Queue minimum of the split cases, and for each: lane 0's beats as (length, beats, eop_at),
# lane 1's length, the reserved cells the documents give lane 1's packet, and whether the
# queue holds shared cells beforehand
SPLIT_MIN = 3
SPLIT_CASES = [
    ("lane 0 admitted, the example of the documents", (512, None, None), 512, 1, False),
    ("lane 0 fails at its first beat by an early eop", (512, 1, 0), 512, 2, False),
    ("lane 0 one-cell packet without eop on its first beat", (200, 2, 1), 512, 2, False),
    ("lane 0 36-cell packet with eop on its first beat", (9216, 1, 0), 768, 3, False),
    ("lane 0 admitted, fails at its second beat", (768, 2, 1), 512, 0, False),
    ("lane 0 fails at its first beat, the queue holds shared cells", (512, 1, 0), 512, 2, True),
]
SPLIT_PORT = 1


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reserved_split_beside_first_beat_failure(dut):
    """4x100G: lane 1's packet decided in the cycle of a lane-0 packet to the same queue, 3
    cells below its minimum. A lane-0 packet that is admitted and fails at its own first beat
    is never charged, so lane 1 takes the reserved cells as if it were alone, also while the
    queue holds shared cells. One that is admitted and fails later leaves lane 1 the reserved
    cells after its charge. Last, a lone first-beat failure leaves the counts of a queue with
    shared cells as they were."""
    env, multicast, admission, rng = await start(dut, 704, MODE_4X100G)
    factory = PacketFactory()
    queues = [queue_of(SPLIT_PORT, tc) for tc in range(len(SPLIT_CASES))]
    await admission.apply([(regs.q_min(queue), SPLIT_MIN) for queue in queues])
    hold_classes(env, [SPLIT_PORT])
    await env.cycles(4)

    # Shared cells first: 3 reserved and 2 shared, then a minimum 3 above the reserved ones
    shared_queues = [queue for row, queue in zip(SPLIT_CASES, queues) if row[4]]
    for queue in shared_queues:
        env.ingress.send(factory.packet((SPLIT_MIN + 2) * 256, port=SPLIT_PORT, tc=queue % 8, src_port=4,
                                        pri=queue % 8))
    await env.wait_until(env.ingress.idle, 2_000, "shared cells sent")
    await env.cycles(16)
    await admission.apply([(regs.q_min(queue), 2 * SPLIT_MIN) for queue in shared_queues])
    await env.cycles(8)

    pairs = []
    for (name, (length, beats, eop_at), second, resv, _), queue in zip(SPLIT_CASES, queues):
        tc = queue % 8
        await env.wait_until(env.ingress.idle, 2_000, "previous pair sent")
        cycle = env.cycle + 8
        first = delayed(factory.packet(length, port=SPLIT_PORT, tc=tc, src_port=2, pri=tc, beats=beats,
                                       eop_at=eop_at), cycle)
        other = delayed(factory.packet(second, port=SPLIT_PORT, tc=tc, src_port=3, pri=tc), cycle)
        env.ingress.send(first + other)
        pairs.append((name, queue, first[0].serial, other[0].serial, resv))
    await env.wait_until(env.ingress.idle, 2_000, "pairs sent")
    for queue in shared_queues:
        env.ingress.send(factory.packet(512, port=SPLIT_PORT, tc=queue % 8, src_port=2, pri=queue % 8, beats=1,
                                        eop_at=0))
    await env.wait_until(env.ingress.idle, 2_000, "lone failures sent")
    await env.cycles(16)

    problems = []
    starts = {plan.serial: cycle for cycle, plan, _, _ in env.scoreboard.beat_log if plan.sop}
    model = env.model
    for name, queue, first, second, resv in pairs:
        if starts.get(first) != starts.get(second):
            problems.append(f"{name}: first beats in cycles {starts.get(first)} and {starts.get(second)}")
        packet = next((entry for entry in model.pending[queue] if entry.serial == second), None)
        if packet is None or packet.group_resv != resv:
            problems.append(f"{name}: the model gives lane 1's packet "
                            f"{None if packet is None else packet.group_resv} reserved cells, the interface "
                            f"document (Two-lane build, Decisions) {resv}")
    fail_if(problems, "stimulus and model")
    await multicast.held(queues=queues, groups="all", admission=admission)
    hold_classes(env, [SPLIT_PORT], on=False)
    await conservation(env, admission, multicast)
    env.log.info("reserved split: %d pairs, queue and group counts and the resv bits of the tags match", len(pairs))


def order_check(env, queue, failed):
    """Packets of the queue left in the order of their last beats, lane 0 first in a cycle,
    and none of the failed ones left."""
    last = {}
    lanes = env.scoreboard.beat_lanes
    for cycle, plan, _, _ in env.scoreboard.beat_log:
        if plan.eop:
            last[plan.serial] = (cycle, lanes.get(plan.serial, 0))
    started = [serial for _, _, seen, serial, index in env.scoreboard.emit_log if seen == queue and index == 0]
    problems = [f"failed packet {serial} left on queue {queue}" for serial in started if serial in failed]
    expected = sorted(started, key=lambda serial: last[serial])
    if started != expected:
        position = next(index for index, (a, b) in enumerate(zip(started, expected)) if a != b)
        problems.append(f"queue {queue}: packet {started[position]} left at position {position}, append order has "
                        f"{expected[position]} there")
    fail_if(problems, "queue order")
    return len(started)


ORDER_QUEUES = (queue_of(3, 2), queue_of(2, 4))
ORDER_ROUNDS = 24


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def failures_among_appends_to_one_queue(dut):
    """8x50G: packets of one lane fail by every kind while the other lane appends good packets
    to the same queue, on a queue of each half, each lane failing in turn. The surviving
    packets leave in append order."""
    env, multicast, admission, rng = await start(dut, 705)
    factory = PacketFactory()
    env.egress.set_mode("line")
    planned = {}
    failed = set()
    for queue in ORDER_QUEUES:
        port, tc = divmod(queue, 8)
        for failing_lane in (0, 1):
            plans = [[], []]
            for index in range(ORDER_ROUNDS):
                for lane in (0, 1):
                    fields = dict(port=port, tc=tc, src_port=rng.choice(sources(lane)), pri=rng.randrange(8))
                    if lane == failing_lane and index % 3 == 1:
                        kind = KINDS[index // 3 % len(KINDS)]
                        linked = linked_for(kind, rng.choice(LINKED))
                        beats = failing(factory, kind, linked, length_for(kind, linked, rng), lane, **fields)
                        closer = beats[linked].serial if "sop inside" in kind else None
                        planned[beats[0].serial] = (kind, closer)
                        failed.add(beats[0].serial)
                        plans[lane] += beats
                    else:
                        plans[lane] += factory.packet(rng.choice((64, 256, 700, 1500, 3000)), **fields)
            env.ingress.send(plans[0])
            env.ingress.send(plans[1])
        await env.wait_until(env.ingress.idle, 20_000, "packets sent")
    check_events(env, planned, "failures among appends")
    await multicast.quiet(admission=admission)
    counts = [order_check(env, queue, failed) for queue in ORDER_QUEUES]
    await conservation(env, admission, multicast)
    env.log.info("failures among appends: %d failed packets, %s packets left in append order on queues %s",
                 len(failed), counts, list(ORDER_QUEUES))
