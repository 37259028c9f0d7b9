"""Per-queue enqueue, drop and mark counters and the watermarks, against the reference model."""
import random

import cocotb

from ltm_env import regs
from ltm_env.counters import (NUM_QUEUE_COUNTERS, Q_DROP_AGED, Q_DROP_BYTES, Q_DROP_LOSSLESS, Q_DROP_PORT_DOWN,
                              Q_DROP_STORM, Q_DROP_STREAM, Q_DROP_THRESHOLD, Q_ENQ_BYTES, Q_ENQ_PKTS, Q_MARK_BYTES,
                              Q_MARK_PKTS, QUEUE_COUNTER_UNMAPPED, DirectReads, QueueCounters, Watermarks, wd_bit)
from ltm_env.env import LtmEnv
from ltm_env.maintenance import FreedEarly, free_queue, poll
from ltm_env.model import ECN_DROP, LOSSLESS_DROP
from ltm_env.multicast import Multicast
from ltm_env.params import MAX_PKT_BYTES, NUM_QUEUES, Event, Mode, cells_of_len, group_of, queue_of
from ltm_env.sched_model import AGE_REMOVE_CYCLES, AgedHeads, AgingBounds
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import bring_up, hold_classes
from ltm_env.traffic import PacketFactory

HELD_PORTS = (0, 1)
FLOWING_PORTS = (2, 3)
# Aging runs on one held queue whose packets are all reserved, so removals move no pool
AGING_TC = 7
AGING_QUEUE = queue_of(1, AGING_TC)
AGING_SOURCE = (3, 7)
AGE_TICK_CYCLES = 64
AGE_LIMIT_TICKS = 3
# Flowing queues take every packet as reserved, so their departures move no pool either
FLOWING_MIN = 400
ALPHA_CODES = list(range(11)) + [regs.ALPHA_NO_LIMIT]


def fail_if(problems, what):
    if problems:
        raise ScoreboardError(f"{what}:\n  " + "\n  ".join(problems))


def random_length(rng):
    pick = rng.random()
    if pick < 0.35:
        return rng.randint(1, 256)
    if pick < 0.75:
        return rng.randint(257, 3000)
    return rng.randint(3001, MAX_PKT_BYTES)


async def checked(counters, problems, what, queues=range(NUM_QUEUES)):
    """Every counter against the model, the differences added to problems."""
    found = []
    await counters.check(found, queues)
    problems += [f"{what}: {line}" for line in found]


def held_settings(rng):
    """Pools, splits, headroom, lossless masks and ECN ramps of the held queues and of the
    groups of ingress ports 0 to 2. An ECN ramp that is on always acts, because the count
    a decision sees may lag the model's."""
    settings = [(regs.EGRESS_POOL, rng.randint(150, 700)), (regs.INGRESS_POOL, rng.randint(150, 700))]
    for port in HELD_PORTS:
        for tc in range(AGING_TC):
            queue = queue_of(port, tc)
            settings.append((regs.q_min(queue), rng.choice([0, 0, rng.randint(1, 30)])))
            settings.append((regs.q_alpha(queue), rng.choice(ALPHA_CODES)))
            if rng.random() < 0.5:
                ctrl = rng.choice([regs.ECN_CTRL_DROP, regs.ECN_CTRL_DROP | regs.ECN_CTRL_ENABLE,
                                   regs.ECN_CTRL_ENABLE])
                settings += [(regs.ecn_kmin(queue), 0), (regs.ecn_kmax(queue), 0), (regs.ecn_ctrl(queue), ctrl)]
            else:
                settings.append((regs.ecn_ctrl(queue), 0))
    for src_port in range(3):
        for pri in range(8):
            group = group_of(src_port, pri)
            settings.append((regs.g_alpha(group), rng.choice(ALPHA_CODES)))
            settings.append((regs.g_headroom(group), rng.choice([0, rng.randint(1, 80)])))
        mask = 0
        for pri in rng.sample(range(8), rng.randint(0, 4)):
            mask |= 1 << pri
        settings.append((regs.lossless(src_port), mask))
    return settings


def fixed_settings(num_cells):
    settings = [(regs.AGE_TICK, AGE_TICK_CYCLES), (regs.age_limit(AGING_TC), AGE_LIMIT_TICKS),
                (regs.q_min(AGING_QUEUE), num_cells)]
    for port in FLOWING_PORTS:
        for tc in range(8):
            settings.append((regs.q_min(queue_of(port, tc)), FLOWING_MIN))
    return settings


def round_packets(rng, factory, held, flowing, aging):
    """Packets of one round in random order, each packet's beats together. Flowing packets
    carry every drop that needs no threshold: discard, port down, stream errors."""
    units = []
    for _ in range(held):
        units.append(factory.packet(random_length(rng), port=rng.choice(HELD_PORTS), tc=rng.randrange(AGING_TC),
                                    src_port=rng.randrange(3), pri=rng.randrange(8), ect=rng.randrange(2)))
    for _ in range(aging):
        units.append(factory.packet(rng.randint(1, 2000), port=1, tc=AGING_TC, src_port=AGING_SOURCE[0],
                                    pri=AGING_SOURCE[1]))

    def good(length=None, **fields):
        fields.setdefault("port", rng.choice(FLOWING_PORTS))
        fields.setdefault("tc", rng.randrange(AGING_TC))
        fields.setdefault("src_port", rng.randrange(4, 8))
        fields.setdefault("pri", rng.randrange(8))
        return factory.packet(length or random_length(rng), **fields)

    for _ in range(flowing):
        pick = rng.random()
        if pick < 0.5:
            units.append(good())
        elif pick < 0.6:
            units.append(good(discard=1))
        elif pick < 0.7:
            units.append(good(port=rng.randrange(4, 8), tc=rng.randrange(8)))
        elif pick < 0.77:
            # sop inside: the next packet starts before the last beat
            length = rng.randint(257, MAX_PKT_BYTES)
            units.append(good(length)[:rng.randint(1, cells_of_len(length) - 1)] + good())
        elif pick < 0.84:
            length = rng.randint(257, MAX_PKT_BYTES)
            units.append(good(length, beats=rng.randint(1, cells_of_len(length) - 1)))
        elif pick < 0.9:
            length = rng.randint(1, MAX_PKT_BYTES)
            count = cells_of_len(length)
            units.append(good(length, beats=count + 1, eop_at=count))
        elif pick < 0.94:
            units.append(factory.orphan(rng.randint(1, 3)))
        elif pick < 0.96:
            units.append(good(port_mask=0))
        elif pick < 0.98:
            units.append(good(0, port_mask=0, beats=rng.randint(1, 3)))
        else:
            # A bad length, to a port that may be down or outside the mode
            units.append(good(rng.choice([0, MAX_PKT_BYTES + 1, 16383]), port=rng.randrange(2, 8),
                              beats=rng.randint(1, 3)))
    rng.shuffle(units)
    plans = [plan for unit in units for plan in unit]
    return plans + good()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def every_cause_at_quiet_points(dut):
    """Random unicast traffic with drops of every cause but the watchdog's: thresholds,
    ECN drops and lossless drops on held queues where every decision is exact, discards,
    ports down or outside the mode and stream errors on flowing queues, aging on a held
    queue, and ECN marks. At each quiet point every counter of the touched queues equals
    the model's."""
    env = LtmEnv(dut, seed=301, max_cycles=200_000)
    admission = await bring_up(env, Mode.M4X50G, hold=HELD_PORTS)
    counters = QueueCounters(env)
    aged = AgedHeads(env, AgingBounds(AGE_TICK_CYCLES, {AGING_TC: AGE_LIMIT_TICKS}))
    counters.count_aging(aged)
    rng = random.Random(301)
    factory = PacketFactory()
    env.egress.set_mode("fast", stall_prob=0.01, stall_cycles=(10, 80))
    env.egress.release_delay = (1, 16)
    removal = AgingBounds(AGE_TICK_CYCLES, {AGING_TC: AGE_LIMIT_TICKS}).aged_by(0, AGING_TC) + AGE_REMOVE_CYCLES

    for round_index in range(3):
        await admission.apply(fixed_settings(env.num_cells) + held_settings(rng))
        if round_index == 1:
            # Port 3 is idle after the last drained quiet point, so nothing is drained
            await env.set_port_enable(0b0111)
        aging = rng.randint(3, 6)
        env.ingress.send(round_packets(rng, factory, held=90, flowing=50, aging=aging))
        await env.wait_until(env.ingress.idle, 40_000, "round sent")
        await env.cycles(removal + aging * 64)
        await aged.settle([AGING_QUEUE])
        await admission.quiet(drain=False, queues="touched", groups="touched", limit=40_000)
        touched = sorted(env.scoreboard.touched_queues)
        fail_if(counters.cross_check(), f"round {round_index}, reference model")
        await counters.check_all(f"round {round_index}, held", touched)

        hold_classes(env, HELD_PORTS, on=False)
        await admission.quiet(queues="touched", groups="touched", limit=60_000)
        await counters.check_all(f"round {round_index}, drained", touched)
        if round_index == 1:
            await env.set_port_enable(0b1111)
        hold_classes(env, HELD_PORTS, on=True)
        await env.cycles(8)
        events = env.model.events
        env.log.info("round %d: %d admitted, %d threshold, %d lossless, %d ECN drops, %d port down, "
                     "%d discards, %d failed, %d aged so far", round_index, events[Event.ADMIT],
                     events[Event.THRESHOLD], events[LOSSLESS_DROP], events[ECN_DROP],
                     events[Event.PORT_DOWN], events[Event.DISCARD],
                     events[Event.CELL_COUNT] + events[Event.SOP_INSIDE], env.model.aged)

    await counters.check_all("every queue at the end", range(NUM_QUEUES))
    fail_if(aged.problems, "aging")
    totals = counters.totals()
    # No storm in this run
    missing = [regs.QUEUE_COUNTER_NAMES[index] for index in range(NUM_QUEUE_COUNTERS)
               if not totals[index] and index != Q_DROP_STORM]
    events = env.model.events
    missing += [str(name) for name in (Event.THRESHOLD, LOSSLESS_DROP, ECN_DROP, Event.PORT_DOWN,
                                       Event.DISCARD, Event.CELL_COUNT, Event.SOP_INSIDE) if not events[name]]
    if not env.model.aged:
        missing.append("aged")
    fail_if(missing, "causes the random traffic never produced")


class Expected:
    """Counts of a directed case worked out from its stimulus alone, beside the model's."""

    def __init__(self):
        self.counts = {}

    def add(self, queue, index, amount=1):
        self.counts[queue, index] = self.counts.get((queue, index), 0) + amount

    def admitted(self, queue, length, marked=False):
        self.add(queue, Q_ENQ_PKTS)
        self.add(queue, Q_ENQ_BYTES, length)
        if marked:
            self.add(queue, Q_MARK_PKTS)
            self.add(queue, Q_MARK_BYTES, length)

    def dropped(self, queue, cause, length):
        self.add(queue, cause)
        self.add(queue, Q_DROP_BYTES, length)

    def value(self, queue, index):
        return self.counts.get((queue, index), 0)

    def against_model(self, counters):
        """The model must give the same counts, or the case or the model is wrong."""
        return [f"model: {regs.QUEUE_COUNTER_NAMES[index]}{queue} is {counters.counts[queue][index]}, the "
                f"stimulus gives {self.value(queue, index)}"
                for queue in range(NUM_QUEUES) for index in range(NUM_QUEUE_COUNTERS)
                if counters.counts[queue][index] != self.value(queue, index)]

    async def against_block(self, counters, problems, what):
        for queue in range(NUM_QUEUES):
            seen = [await counters.read(queue, index) for index in range(NUM_QUEUE_COUNTERS)]
            wrong = [f"{regs.QUEUE_COUNTER_NAMES[index]} {seen[index]} (expected {self.value(queue, index)})"
                     for index in range(NUM_QUEUE_COUNTERS) if seen[index] != self.value(queue, index)]
            if wrong:
                problems.append(f"{what}, queue {queue}: " + ", ".join(wrong))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def directed_causes(dut):
    """Every drop cause in 4x50G with port 3 disabled and ports 4 to 7 outside the mode,
    most on a queue of their own: a threshold, an ECN drop, ECN marks, a lossless drop,
    multicast drops for lack of replica ids in a lossy and a lossless group, bad lengths,
    discards, a cell count and a sop inside after admission, unicast to a port that is down
    and to one outside the mode, multicast masks with ports down, bad lengths and discards
    on multicast masks, aged heads, a flush that counts nothing, a storm with its drain and
    its drops (a multicast mask that loses a port to it among them), and the drain of a port
    taken down with unicast and replicas queued. The expected counts come from the stimulus,
    and the model must agree with them. Random unicast and multicast masks over all eight
    port bits follow, checked against the model."""
    env = LtmEnv(dut, seed=306, max_cycles=150_000)
    multicast = Multicast(env)
    admission = await bring_up(env, Mode.M4X50G)
    counters = QueueCounters(env)
    aging_tc, storm_tc, flush_tc = 5, 6, 7
    aged = AgedHeads(env, AgingBounds(AGE_TICK_CYCLES, {aging_tc: AGE_LIMIT_TICKS}))
    counters.count_aging(aged)
    freed = FreedEarly(env)
    factory = PacketFactory()
    expected = Expected()
    apb = env.apb
    problems = []

    def send(length, port, tc, src=(2, 0), **fields):
        env.ingress.send(factory.packet(length, port=port, tc=tc, src_port=src[0], pri=src[1], **fields))

    def send_mask(length, ports, tc, src=(2, 0), **fields):
        mask = sum(1 << port for port in ports)
        env.ingress.send(factory.packet(length, port_mask=mask, tc=tc, src_port=src[0], pri=src[1], **fields))

    async def held_quiet(what):
        await env.wait_until(env.ingress.idle, 20_000, f"{what} sent")
        await multicast.held(queues="all", admission=admission)

    # Port 3 down from the start. Queues that keep packets take them as reserved.
    await env.set_port_enable(0b0111)
    lossless_src = (7, 3)
    lossy_ids, lossless_ids, two_ids = (5, 1), (5, 2), (4, 5)
    one_id = regs.g_mc_ids_value(1, 0)
    held = [queue_of(1, aging_tc), queue_of(1, storm_tc), queue_of(1, flush_tc), queue_of(2, 0), queue_of(2, 3)]
    await admission.apply([(regs.AGE_TICK, AGE_TICK_CYCLES), (regs.age_limit(aging_tc), AGE_LIMIT_TICKS),
                           (regs.q_alpha(queue_of(0, 0)), 0), (regs.lossless(lossless_src[0]), 1 << lossless_src[1]),
                           (regs.g_alpha(group_of(*lossless_src)), 0), (regs.lossless(1), 1 << storm_tc),
                           (regs.ecn_ctrl(queue_of(0, 1)), regs.ECN_CTRL_DROP),
                           (regs.ecn_ctrl(queue_of(0, 2)), regs.ECN_CTRL_ENABLE),
                           (regs.lossless(lossless_ids[0]), 1 << lossless_ids[1]),
                           (regs.g_mc_ids(group_of(*lossy_ids)), one_id),
                           (regs.g_mc_ids(group_of(*lossless_ids)), one_id),
                           (regs.g_mc_ids(group_of(*two_ids)), regs.g_mc_ids_value(2, 0))]
                          + [(regs.q_min(queue), 400) for queue in held])
    timeout, restore = 400, 50
    await counters.wd_write(regs.WD_TIMEOUT, timeout)
    await counters.wd_write(regs.WD_RESTORE, restore)
    await admission.commit()
    hold_classes(env, [1], classes=[aging_tc, storm_tc, flush_tc])
    env.egress.set_mode("fast")
    await env.cycles(8)

    # Threshold and lossless drops: with both pools at 127 cells, alpha 1/128 is a limit of zero
    await admission.apply([(regs.EGRESS_POOL, 127), (regs.INGRESS_POOL, 127)])
    for length in (100, 700, 3000, MAX_PKT_BYTES):
        send(length, 0, 0)
        expected.dropped(queue_of(0, 0), Q_DROP_THRESHOLD, length)
    for length in (64, 1000, 5000):
        send(length, 0, 3, src=lossless_src)
        expected.dropped(queue_of(0, 3), Q_DROP_LOSSLESS, length)
    await held_quiet("threshold and lossless drops")
    await admission.apply([(regs.EGRESS_POOL, env.num_cells), (regs.INGRESS_POOL, env.num_cells)])

    # ECN drops and marks: a ramp with both ends at 0 always acts
    for length in (200, 2000, 9000):
        send(length, 0, 1)
        expected.dropped(queue_of(0, 1), Q_DROP_THRESHOLD, length)
    for length, ect in ((300, 1), (1500, 1), (500, 0), (64, 1), (256, 0)):
        send(length, 0, 2, ect=ect)
        expected.admitted(queue_of(0, 2), length, marked=bool(ect))

    # Stream drops at the decision, and packets that fail after it
    for length, beats in ((0, 1), (MAX_PKT_BYTES + 1, 2), (16383, 1)):
        send(length, 0, 4, beats=beats)
        expected.dropped(queue_of(0, 4), Q_DROP_STREAM, length)
    for length in (128, 4000):
        send(length, 0, 5, discard=1)
        expected.dropped(queue_of(0, 5), Q_DROP_STREAM, length)
    send(1000, 0, 6, beats=2)
    send(300, 0, 6, beats=1)
    for length in (1000, 300):
        expected.admitted(queue_of(0, 6), length)
        expected.dropped(queue_of(0, 6), Q_DROP_STREAM, length)
    env.ingress.send(factory.packet(2000, port=0, tc=7, src_port=2, pri=0)[:3]
                     + factory.packet(500, port=1, tc=0, src_port=2, pri=0))
    expected.admitted(queue_of(0, 7), 2000)
    expected.dropped(queue_of(0, 7), Q_DROP_STREAM, 2000)
    expected.admitted(queue_of(1, 0), 500)

    # Ports down or outside the mode, whatever else is wrong with the packet
    for length in (64, 2500):
        send(length, 3, 0)
        expected.dropped(queue_of(3, 0), Q_DROP_PORT_DOWN, length)
    send(9300, 3, 7)
    send(333, 3, 7, discard=1)
    for length in (9300, 333):
        expected.dropped(queue_of(3, 7), Q_DROP_PORT_DOWN, length)
    for length in (777, 64):
        send(length, 5, 0)
        expected.dropped(queue_of(5, 0), Q_DROP_PORT_DOWN, length)

    # Multicast masks with ports down: two replicas, and one port left (a unicast packet)
    for length in (1000, 300):
        send_mask(length, (1, 2, 3, 6), 1)
        expected.admitted(queue_of(1, 1), length)
        expected.admitted(queue_of(2, 1), length)
        expected.dropped(queue_of(3, 1), Q_DROP_PORT_DOWN, length)
        expected.dropped(queue_of(6, 1), Q_DROP_PORT_DOWN, length)
    # A cell count error after admission is a stream drop on both queues it was admitted to
    send_mask(1000, (1, 2, 3), 1, beats=2)
    expected.admitted(queue_of(1, 1), 1000)
    expected.admitted(queue_of(2, 1), 1000)
    expected.dropped(queue_of(1, 1), Q_DROP_STREAM, 1000)
    expected.dropped(queue_of(2, 1), Q_DROP_STREAM, 1000)
    expected.dropped(queue_of(3, 1), Q_DROP_PORT_DOWN, 1000)
    send_mask(450, (1, 3, 5), 2)
    expected.admitted(queue_of(1, 2), 450)
    for port in (3, 5):
        expected.dropped(queue_of(port, 2), Q_DROP_PORT_DOWN, 450)
    # A bad length and a discard on a mask: stream on the ports up, port down on the other
    send_mask(9999, (1, 2, 3), 3, beats=2)
    send_mask(600, (1, 2, 3), 3, discard=1)
    for length in (9999, 600):
        expected.dropped(queue_of(1, 3), Q_DROP_STREAM, length)
        expected.dropped(queue_of(2, 3), Q_DROP_STREAM, length)
        expected.dropped(queue_of(3, 3), Q_DROP_PORT_DOWN, length)

    # Replica ids: a shared id limit of 1 leaves no room for two replicas, and the lossless
    # group has no id headroom either
    for length in (200, 2600):
        send_mask(length, (1, 2, 3, 4), flush_tc, src=lossy_ids)
        for port in (1, 2):
            expected.dropped(queue_of(port, flush_tc), Q_DROP_THRESHOLD, length)
        for port in (3, 4):
            expected.dropped(queue_of(port, flush_tc), Q_DROP_PORT_DOWN, length)
    for length in (90, 1800, 64):
        send_mask(length, (1, 2), aging_tc, src=lossless_ids)
        for port in (1, 2):
            expected.dropped(queue_of(port, aging_tc), Q_DROP_LOSSLESS, length)

    # Aged heads of a paused queue, and a flushed one that counts nothing
    for length in (100, 2000, 700):
        send(length, 1, aging_tc, src=(4, 0))
        expected.admitted(queue_of(1, aging_tc), length)
        expected.dropped(queue_of(1, aging_tc), Q_DROP_AGED, length)
    for length in (400, 1200, 64):
        send(length, 1, flush_tc, src=(4, 1))
        expected.admitted(queue_of(1, flush_tc), length)
    await env.wait_until(env.ingress.idle, 20_000, "directed drops sent")
    # Each head is removed within the bound once it is the head, so three heads take three
    aged_by = AgingBounds(AGE_TICK_CYCLES, {aging_tc: AGE_LIMIT_TICKS}).aged_by(0, aging_tc)
    await poll(env, lambda: apb.read_ok(regs.queue_stats(queue_of(1, aging_tc))[0]), lambda packets: packets == 0,
               aged_by + 3 * AGE_REMOVE_CYCLES, "aged heads removed")
    await aged.settle([queue_of(1, aging_tc)])
    await held_quiet("aging")
    await env.flush_queue(queue_of(1, flush_tc))
    await env.cycles(2)
    await env.finish_flushes(queues=[queue_of(1, flush_tc)])
    await held_quiet("flush")
    fail_if(expected.against_model(counters), "model against the stimulus, before the storm")
    await expected.against_block(counters, problems, "before the storm")

    # Storm: the paused lossless class holds packets until the watchdog drains it
    storm_queue = queue_of(1, storm_tc)
    freed.queues.add(storm_queue)
    for length in (800, 64, 3000):
        send(length, 1, storm_tc, src=(6, 0))
        expected.admitted(storm_queue, length)
        expected.dropped(storm_queue, Q_DROP_STORM, length)
    await poll(env, lambda: apb.read_ok(regs.WD_STATUS_LO), lambda status: (status >> wd_bit(1, storm_tc)) & 1,
               timeout + 2_000, f"storm of queue {storm_queue}")
    counters.storm_begins(storm_queue)
    await poll(env, lambda: apb.read_ok(regs.queue_stats(storm_queue)[0]), lambda packets: packets == 0,
               5_000, f"queue {storm_queue} drained by the watchdog")
    await env.cycles(200)
    free_queue(env.model, storm_queue)
    for length in (100, MAX_PKT_BYTES):
        send(length, 1, storm_tc, src=(6, 0))
        expected.dropped(storm_queue, Q_DROP_STORM, length)
    # Port 1 leaves the mask for its storm, so port 2 takes a unicast packet
    send_mask(500, (1, 2), storm_tc, src=(6, 0))
    expected.dropped(storm_queue, Q_DROP_STORM, 500)
    expected.admitted(queue_of(2, storm_tc), 500)
    # Port 3 is down and port 1 in a storm, so the storm rule drops it
    send_mask(1300, (1, 3), storm_tc, src=(6, 0))
    expected.dropped(storm_queue, Q_DROP_STORM, 1300)
    expected.dropped(queue_of(3, storm_tc), Q_DROP_PORT_DOWN, 1300)
    await held_quiet("storm drops")
    wd_drops = await apb.read_ok(regs.counter(regs.CNT_WD_DROP))
    if wd_drops != 4:
        problems.append(f"CNT_WD_DROP {wd_drops} after the storm drops, expected 4")
    hold_classes(env, [1], on=False, classes=[storm_tc])
    await poll(env, lambda: apb.read_ok(regs.WD_STATUS_LO), lambda status: not (status >> wd_bit(1, storm_tc)) & 1,
               restore + 200, f"end of the storm of queue {storm_queue}")
    counters.storm_ends(storm_queue)
    freed.queues.discard(storm_queue)

    # Port 2 taken down with packets queued behind paused classes, and with packets queued
    # and scheduled behind an egress side that returns no credit. Sixteen cells (four packets)
    # leave, one more packet may be picked while the port's committed cells are below three,
    # and the rest wait in their queue. Only the waiting ones count as port down.
    hold_classes(env, [2], classes=[3, 4])
    env.egress.set_mode("hold", [2])
    await env.cycles(8)
    for length in (256, 1024, 5000):
        send(length, 2, 3, src=(4, 2))
        expected.admitted(queue_of(2, 3), length)
        expected.dropped(queue_of(2, 3), Q_DROP_PORT_DOWN, length)
    stalled = 8
    for _ in range(stalled):
        send(1000, 2, 0, src=(4, 2))
        expected.admitted(queue_of(2, 0), 1000)
    for length in (700, 64):
        send_mask(length, (1, 2), 4, src=(4, 3))
        expected.admitted(queue_of(1, 4), length)
        expected.admitted(queue_of(2, 4), length)
        expected.dropped(queue_of(2, 4), Q_DROP_PORT_DOWN, length)
    # A group with a shared id limit of two: the paused replica keeps one id, so whenever the
    # other one is given back, no later packet of two replicas finds room
    for index, length in enumerate((333, 1500, 90)):
        send_mask(length, (1, 2), 4, src=two_ids)
        if index == 0:
            expected.admitted(queue_of(1, 4), length)
            expected.admitted(queue_of(2, 4), length)
            expected.dropped(queue_of(2, 4), Q_DROP_PORT_DOWN, length)
        else:
            expected.dropped(queue_of(1, 4), Q_DROP_THRESHOLD, length)
            expected.dropped(queue_of(2, 4), Q_DROP_THRESHOLD, length)
    await held_quiet("port 2 filled")
    waiting = await apb.read_ok(regs.queue_stats(queue_of(2, 0))[0])
    if waiting not in (stalled - 5, stalled - 4):
        problems.append(f"queue {queue_of(2, 0)} holds {waiting} packets behind a stalled egress side, expected "
                        f"{stalled - 5} or {stalled - 4}")
    for _ in range(waiting):
        expected.dropped(queue_of(2, 0), Q_DROP_PORT_DOWN, 1000)
    env.log.info("queue %d: %d of %d packets waiting behind the stalled egress side at the port down",
                 queue_of(2, 0), waiting, stalled)
    freed.ports.add(2)
    await env.set_port_enable(0b0011)
    await env.finish_flushes(ports=[2])
    for length, tc in ((64, 0), (123, 2)):
        send(length, 2, tc)
        expected.dropped(queue_of(2, tc), Q_DROP_PORT_DOWN, length)
    hold_classes(env, [1, 2], on=False)
    await multicast.quiet(admission=admission)

    fail_if(expected.against_model(counters), "model against the stimulus")
    await expected.against_block(counters, problems, "after the directed cases")
    # CNT_WD_DROP and WD_STATUS
    await counters.check(problems, queues=())
    fail_if(aged.problems + problems, "directed causes")

    # Random masks over all eight port bits with ports 0 and 1 up, against the model. Port 0
    # marks every ECN-capable packet and classes 0 to 3 of port 1 drop every packet that is
    # not, which a mask keeping two ports never takes.
    settings = [(regs.age_limit(aging_tc), 0), (regs.q_alpha(queue_of(0, 0)), regs.ALPHA_NO_LIMIT),
                (regs.lossless(lossless_src[0]), 0), (regs.g_alpha(group_of(*lossless_src)), regs.ALPHA_NO_LIMIT),
                (regs.lossless(1), 0), (regs.lossless(lossless_ids[0]), 0)]
    all_ids = regs.g_mc_ids_value(env.model.num_replicas, 0)
    settings += [(regs.g_mc_ids(group_of(*group)), all_ids) for group in (lossy_ids, lossless_ids, two_ids)]
    for tc in range(8):
        settings.append((regs.ecn_ctrl(queue_of(0, tc)), regs.ECN_CTRL_ENABLE))
        settings.append((regs.ecn_ctrl(queue_of(1, tc)), regs.ECN_CTRL_DROP if tc < 4 else 0))
    await admission.apply(settings)
    # Aging is off from here, and a unicast packet may leave ahead of a replica that ended
    # before it, so no packet left behind is taken as aged
    aged._through = lambda *args, **kwargs: None
    env.egress.set_mode("fast", stall_prob=0.02, stall_cycles=(4, 40))
    rng = random.Random(306)

    def unit():
        mask = rng.choice([1 << rng.randrange(8), rng.randrange(1, 256), rng.randrange(1, 256), 0b0011, 0b1111])
        fields = dict(port_mask=mask, tc=rng.randrange(8), src_port=rng.randrange(8), pri=rng.randrange(8),
                      ect=rng.randrange(2))
        pick = rng.random()
        if pick < 0.05:
            return factory.packet(rng.randint(1, 3000), discard=1, **fields)
        if pick < 0.08:
            return factory.packet(rng.choice([0, MAX_PKT_BYTES + 1]), beats=rng.randint(1, 2), **fields)
        length = rng.randint(1, 4000)
        if pick < 0.12 and cells_of_len(length) > 1:
            return factory.packet(length, beats=rng.randint(1, cells_of_len(length) - 1), **fields)
        return factory.packet(length, **fields)

    before = counters.totals()
    plans = []
    for _ in range(300):
        plans += unit()
    env.ingress.send(plans)
    await multicast.quiet(admission=admission)
    await counters.check_all("random masks", range(NUM_QUEUES))
    moved = [after - earlier for after, earlier in zip(counters.totals(), before)]
    missing = [regs.QUEUE_COUNTER_NAMES[index] for index in (Q_ENQ_PKTS, Q_MARK_PKTS, Q_MARK_BYTES,
                                                               Q_DROP_THRESHOLD, Q_DROP_STREAM, Q_DROP_PORT_DOWN)
               if not moved[index]]
    env.log.info("random masks: multicast %s", multicast.stats())
    fail_if(missing, "counters the random masks never moved")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def reads_racing_traffic(dut):
    """Reads in live traffic return a count between the model's counts before and after
    the read's setup phase, never falling, and the high word the low read latched. Some
    packets go to ports outside 2x100G, so the port-down counters move too."""
    env = LtmEnv(dut, seed=302, max_cycles=120_000)
    await env.start_and_init()
    counters = QueueCounters(env)
    reads = DirectReads(env)
    await env.bring_up(Mode.M2X100G)
    rng = random.Random(302)
    factory = PacketFactory()
    env.egress.set_mode("fast")
    queues = [queue_of(port, tc) for port in (0, 1) for tc in (0, 2, 5)]
    outside = queue_of(2, 1)

    def traffic():
        for _ in range(1_500):
            queue = rng.choice(queues + [outside])
            yield factory.packet(rng.randint(1, 1200), port=queue // 8, tc=queue % 8, src_port=rng.randrange(8),
                                 pri=rng.randrange(8), discard=int(rng.random() < 0.1))

    env.ingress.source = traffic()
    problems = []
    last = {}
    count = 0
    while not env.ingress.idle() and len(problems) < 20:
        await env.cycles(rng.randint(0, 12))
        count += 1
        if rng.random() < 0.2:
            queue, index = outside, rng.choice([Q_DROP_PORT_DOWN, Q_DROP_BYTES])
        else:
            queue = rng.choice(queues)
            index = rng.choice([Q_ENQ_PKTS, Q_ENQ_BYTES, Q_DROP_STREAM, Q_DROP_BYTES])
        value = await reads.racing(counters, queue, index, problems)
        if value is not None and value < last.get((queue, index), 0):
            problems.append(f"{regs.QUEUE_COUNTER_NAMES[index]}{queue} fell from {last[queue, index]} to {value}")
        last[queue, index] = value or 0

    # The latch is one for the block: a high word read after another counter's low word
    low = await reads.transfer(regs.queue_counter(queues[0], Q_ENQ_BYTES)[0])
    high = await reads.transfer(regs.queue_counter(queues[1], Q_ENQ_PKTS)[1])
    if high["data"] != 0 or low["error"] or high["error"]:
        problems.append(f"high word of queue {queues[1]} after the low word of queue {queues[0]}: "
                        f"0x{high['data']:x}, expected the latched half 0")
    # Both ends of the window: three wait states on a low word, none on a high word
    for queue, index in ((0, 0), (NUM_QUEUES - 1, NUM_QUEUE_COUNTERS - 1)):
        await reads.racing(counters, queue, index, problems)
    fail_if(problems, "counter reads in traffic")
    await env.quiet(queues="all", groups="all")
    await counters.check_all("after the racing reads", range(NUM_QUEUES))
    if not counters.counts[outside][Q_DROP_PORT_DOWN]:
        raise ScoreboardError("case setup: no packet went to a port outside the mode")
    env.log.info("%d racing reads checked over %d counters", count, len(last))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def writes_refused_and_cleared_by_reset_only(dut):
    """Counters refuse writes, keep their values through a queue flush, which counts
    nothing, and return to zero only with a reset of the block."""
    env = LtmEnv(dut, seed=303, max_cycles=150_000)
    admission = await bring_up(env, Mode.M2X100G, hold=[1])
    counters = QueueCounters(env)
    apb = env.apb
    factory = PacketFactory()
    flushed = queue_of(1, 4)
    for index in range(12):
        env.ingress.send(factory.packet(100 + 300 * index, port=index % 2, tc=4, src_port=2, pri=index % 8,
                                        discard=int(index == 5)))
    # Packets that fail at their first beat or later: admitted, then dropped (stream)
    env.ingress.send(factory.packet(1181, port=0, tc=1, beats=1))
    env.ingress.send(factory.packet(2000, port=0, tc=2, beats=3))
    env.ingress.send(factory.packet(700, port=0, tc=2, beats=4, eop_at=3))
    # A first beat inside a packet: the failure and the next decision meet in one cycle, on
    # one queue and on two
    env.ingress.send(factory.packet(1181, port=0, tc=3)[:2] + factory.packet(500, port=0, tc=3))
    env.ingress.send(factory.packet(900, port=0, tc=5)[:1] + factory.packet(400, port=0, tc=6))
    await admission.quiet(drain=False, queues="all", groups="all")
    problems = []
    await checked(counters, problems, "before the writes")

    # Writes are refused and change nothing, whatever the model says
    written = (0, 4, flushed, 63)
    before = {queue: [await counters.read(queue, index) for index in range(NUM_QUEUE_COUNTERS)]
              for queue in written}
    for queue in written:
        for index in range(NUM_QUEUE_COUNTERS):
            for word, addr in zip(("low", "high"), regs.queue_counter(queue, index)):
                if not await apb.write(addr, 0x5A5A5A5A):
                    problems.append(f"write to the {word} word of {regs.QUEUE_COUNTER_NAMES[index]}{queue} "
                                    f"without pslverr")
        for offset in QUEUE_COUNTER_UNMAPPED:
            addr = regs.queue_counter(queue, 0)[0] + offset
            _, error = await apb.read(addr)
            if not error or not await apb.write(addr, 0):
                problems.append(f"access to unmapped 0x{addr:04x} without pslverr")
    for queue in written:
        after = [await counters.read(queue, index) for index in range(NUM_QUEUE_COUNTERS)]
        if after != before[queue]:
            problems.append(f"queue {queue}: counters {before[queue]} became {after} after refused writes")

    # A flush removes packets without counting them
    await env.flush_queue(flushed)
    await env.cycles(2)
    await env.finish_flushes(queues=[flushed])
    await admission.quiet(queues="all", groups="all")
    await checked(counters, problems, "after a flush")

    # A reset clears them
    await env.reset()
    counters.reset()
    await env.wait_init()
    await checked(counters, problems, "after a reset")
    fail_if(problems, "counter writes, flush and reset")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def dr5_multicast_updates_eight_queues(dut):
    """DR-5: multicast packets to all eight ports of 8x25G, back to back, each with one
    replica admitted and seven dropped by their queue check, update eight queues in one
    cycle. Reads of those counters in the same burst stay within bounds, and nothing is
    lost."""
    env = LtmEnv(dut, seed=304, max_cycles=120_000)
    Multicast(env)
    tc = 3
    admission = await bring_up(env, Mode.M8X25G)
    hold_classes(env, [0], classes=[tc])
    await env.cycles(4)
    counters = QueueCounters(env)
    reads = DirectReads(env)
    kept = queue_of(0, tc)
    dropped = [queue_of(port, tc) for port in range(1, 8)]
    # Alpha 1/128 of at most 127 free cells is a limit of zero, and no limit on the kept queue
    settings = [(regs.EGRESS_POOL, 127)] + [(regs.q_alpha(queue), 0) for queue in dropped]
    await admission.apply(settings)
    factory = PacketFactory()
    packets = 100
    length = 200
    plans = []
    for _ in range(packets):
        plans += factory.packet(length, port_mask=0xFF, tc=tc, src_port=5, pri=2)
    env.ingress.send(plans)

    problems = []
    while not env.ingress.idle() or env.cycle < env.ingress.last_beat_cycle.get(factory.serial, 0) + 16:
        for queue, index in [(kept, Q_ENQ_PKTS)] + [(queue, Q_DROP_THRESHOLD) for queue in dropped]:
            await reads.racing(counters, queue, index, problems)
    fail_if(problems, "reads in the multicast burst")

    await admission.quiet(drain=False, queues="all", groups="all")
    await counters.check_all("after the burst, held", range(NUM_QUEUES))
    expected = [(kept, Q_ENQ_PKTS, packets), (kept, Q_ENQ_BYTES, packets * length)]
    for queue in dropped:
        expected += [(queue, Q_DROP_THRESHOLD, packets), (queue, Q_DROP_BYTES, packets * length)]
    for queue, index, value in expected:
        if counters.counts[queue][index] != value:
            problems.append(f"model: {regs.QUEUE_COUNTER_NAMES[index]}{queue} is {counters.counts[queue][index]}, "
                            f"the case needs {value}")
    fail_if(problems, "DR-5 case setup")
    hold_classes(env, [0], on=False, classes=[tc])
    await admission.quiet(queues="all", groups="all")
    await counters.check_all("drained", range(NUM_QUEUES))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def watermarks_since_last_read(dut):
    """Q_WATERMARK and G_WATERMARK hold the highest count since their last read, and a
    read sets them to the count of that moment. Counts rise only while port 1 is held
    and fall only while it drains, so the model's marks are exact."""
    env = LtmEnv(dut, seed=305, max_cycles=150_000)
    admission = await bring_up(env, Mode.M2X100G, hold=[1])
    marks = Watermarks(env)
    rng = random.Random(305)
    factory = PacketFactory()
    queues = [queue_of(1, tc) for tc in (0, 3, 6)]
    lossless_group = group_of(3, 2)
    groups = [group_of(2, 1), lossless_group, group_of(6, 0)]
    # One group goes to headroom past seven shared cells
    await admission.apply([(regs.INGRESS_POOL, 1000), (regs.lossless(3), 1 << 2),
                           (regs.g_alpha(lossless_group), 0), (regs.g_headroom(lossless_group), 400)])
    problems = []

    def fill(count):
        for _ in range(count):
            group = rng.choice(groups)
            queue = rng.choice(queues)
            env.ingress.send(factory.packet(rng.randint(1, 3000), port=1, tc=queue % 8,
                                            src_port=group // 8, pri=group % 8))

    async def held():
        await admission.quiet(drain=False, queues="all", groups="all")
        marks.note()

    async def drain(cycles=None):
        hold_classes(env, [1], on=False)
        if cycles is None:
            await admission.quiet(queues="all", groups="all")
        else:
            await env.cycles(cycles)
            hold_classes(env, [1], on=True)
            await env.cycles(8)
            await admission.quiet(drain=False, queues="all", groups="all")
            return
        hold_classes(env, [1], on=True)
        await env.cycles(8)

    # Rise, read twice, drain, read twice
    fill(40)
    await held()
    await marks.check(problems, queues, groups)
    await marks.check(problems, queues, groups)
    await drain()
    await marks.check(problems, queues, groups)
    await marks.check(problems, queues, groups)

    # Rise, part drain, a smaller rise: the first peak stays
    fill(30)
    await held()
    await drain(400)
    fill(6)
    await held()
    await marks.check(problems, queues, groups)
    await drain()
    await marks.check(problems, queues, groups)
    fail_if(problems, "watermarks")
