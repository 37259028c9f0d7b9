"""Per-queue enqueue, drop and mark counters and the watermarks, against the reference model."""
import random

import cocotb

from ltm_env import regs
from ltm_env.counters import (NUM_QUEUE_COUNTERS, Q_DROP_BYTES, Q_DROP_OTHER, Q_DROP_THRESHOLD, Q_ENQ_BYTES,
                              Q_ENQ_PKTS, QUEUE_COUNTER_UNMAPPED, DirectReads, QueueCounters, Watermarks)
from ltm_env.env import LtmEnv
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
            units.append(good(rng.choice([0, MAX_PKT_BYTES + 1, 16383]), beats=rng.randint(1, 3)))
    rng.shuffle(units)
    plans = [plan for unit in units for plan in unit]
    return plans + good()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def every_cause_at_quiet_points(dut):
    """Random unicast traffic with drops of every cause but the watchdog's: thresholds,
    ECN drops and lossless drops on held queues where every decision is exact, discards,
    ports down and stream errors on flowing queues, aging on a held queue, and ECN marks.
    At each quiet point every counter of the touched queues equals the model's."""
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
    missing = [regs.QUEUE_COUNTER_NAMES[index] for index in range(NUM_QUEUE_COUNTERS) if not totals[index]]
    events = env.model.events
    missing += [str(name) for name in (Event.THRESHOLD, LOSSLESS_DROP, ECN_DROP, Event.PORT_DOWN,
                                       Event.DISCARD, Event.CELL_COUNT, Event.SOP_INSIDE) if not events[name]]
    if not env.model.aged:
        missing.append("aged")
    fail_if(missing, "causes the random traffic never produced")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def reads_racing_traffic(dut):
    """Reads in live traffic return a count between the model's counts before and after
    the read's setup phase, never falling, and the high word the low read latched."""
    env = LtmEnv(dut, seed=302, max_cycles=120_000)
    await env.start_and_init()
    counters = QueueCounters(env)
    reads = DirectReads(env)
    await env.bring_up(Mode.M2X100G)
    rng = random.Random(302)
    factory = PacketFactory()
    env.egress.set_mode("fast")
    queues = [queue_of(port, tc) for port in (0, 1) for tc in (0, 2, 5)]

    def traffic():
        for _ in range(1_500):
            queue = rng.choice(queues)
            yield factory.packet(rng.randint(1, 1200), port=queue // 8, tc=queue % 8, src_port=rng.randrange(8),
                                 pri=rng.randrange(8), discard=int(rng.random() < 0.1))

    env.ingress.source = traffic()
    problems = []
    last = {}
    count = 0
    while not env.ingress.idle() and len(problems) < 20:
        await env.cycles(rng.randint(0, 12))
        count += 1
        queue = rng.choice(queues)
        index = rng.choice([Q_ENQ_PKTS, Q_ENQ_BYTES, Q_DROP_OTHER, Q_DROP_BYTES])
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
    fail_if(problems, "counter reads in traffic")
    await env.quiet(queues="all", groups="all")
    await counters.check_all("after the racing reads", range(NUM_QUEUES))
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
    # Packets that fail at their first beat or later: admitted, then dropped (other)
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
