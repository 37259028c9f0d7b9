"""ECN marking and ECN drop on each queue's ramp, checked against the probability statistically."""
import math
import random

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.model import ECN_DROP, ECN_MARK, ECN_ONE
from ltm_env.params import MAX_PKT_BYTES, MAX_PKT_CELLS, Event, Mode, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import bring_up, fail_if, hold_classes
from ltm_env.traffic import PacketFactory

# Binomial bound on the count of marks or drops
SIGMAS = 4
# Packets of one queue at least this far apart, so the count seen by each decision is exact
SPACING = (5, 9)
# Cycles from a first beat until its drop shows in the event counter
COUNTER_SEEN = 10
# Jumbo frames on the saturated ramp, 36 cells each
SATURATION_PACKETS = 300


def binomial_check(label, outcomes, problems, log):
    """outcomes: (probability in 1/65536, happened). The count must be within SIGMAS
    standard deviations of its mean, over the whole ramp and over each quarter of it."""
    ramp = [(p, happened) for p, happened in outcomes if 1 < p < ECN_ONE]
    ramp.sort(key=lambda item: item[0])
    quarter = max(1, len(ramp) // 4)
    parts = [("ramp", ramp)] + [(f"quarter {index + 1}", ramp[index * quarter:(index + 1) * quarter])
                                for index in range(4)]
    figures = []
    for name, part in parts:
        if not part:
            continue
        mean = sum(p / ECN_ONE for p, _ in part)
        sigma = math.sqrt(sum((p / ECN_ONE) * (1 - p / ECN_ONE) for p, _ in part))
        seen = sum(1 for _, happened in part if happened)
        figures.append(f"{name}: {len(part)} packets, {seen} seen, mean {mean:.1f}, sigma {sigma:.1f}")
        if abs(seen - mean) > SIGMAS * max(sigma, 1.0):
            problems.append(f"{label} {name}: {seen} of {len(part)} packets, expected {mean:.1f} +/- "
                            f"{SIGMAS} x {sigma:.1f}")
    for line in figures:
        log.info("%s %s", label, line)
    return figures


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def mark_ramps(dut):
    """Two held queues with their own ramps take single-cell ECN-capable packets, so the
    count seen by each decision is the number of packets before it, the first 50 of one
    queue as reserved cells. Marks are read on egr_ce when the queues drain."""
    env = LtmEnv(dut, seed=401, max_cycles=300_000)
    admission = await bring_up(env, Mode.M2X100G, hold=[0])
    rng = random.Random(401)
    factory = PacketFactory()
    ramps = {queue_of(0, 2): (100, 1100, 32768, 33), queue_of(0, 5): (0, 1400, 65535, 47)}
    # Reserved cells count on the ramp as well
    settings = [(regs.q_min(queue_of(0, 2)), 50)]
    for queue, (kmin, kmax, pmax, slope) in ramps.items():
        settings += [(regs.ecn_kmin(queue), kmin), (regs.ecn_kmax(queue), kmax), (regs.ecn_pmax(queue), pmax),
                     (regs.ecn_slope(queue), slope), (regs.ecn_ctrl(queue), regs.ECN_CTRL_ENABLE)]
    await admission.apply(settings)

    counts = {queue: kmax + 150 for queue, (_, kmax, _, _) in ramps.items()}
    order = [queue for queue, count in counts.items() for _ in range(count)]
    rng.shuffle(order)
    cycle = env.cycle + 8
    queue_next = {queue: cycle for queue in ramps}
    plans = []
    for queue in order:
        packet = factory.packet(rng.randint(1, 256), port=0, tc=queue % 8, src_port=rng.randrange(8),
                                pri=rng.randrange(8), ect=1)
        cycle = max(cycle + 1, queue_next[queue])
        packet[0].not_before = cycle
        queue_next[queue] = cycle + rng.randint(*SPACING)
        plans += packet
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 40_000, "packets sent")
    gaps = {}
    for queue in ramps:
        cycles = sorted(entry[0] for entry in env.scoreboard.beat_log if entry[1].sop
                        and queue_of(0, entry[1].tc) == queue)
        gaps[queue] = min(b - a for a, b in zip(cycles, cycles[1:]))
    hold_classes(env, [0], on=False)
    await admission.quiet(queues="all", groups="all", limit=60_000)

    problems = []
    for queue, gap in gaps.items():
        if gap < SPACING[0]:
            problems.append(f"queue {queue}: two packets {gap} cycles apart, the count seen may lag")
    binomial_check("ECN marks", admission.marks, problems, env.log)
    certain = env.model.events[ECN_MARK] - sum(1 for _, marked in admission.marks if marked)
    env.log.info("ECN marks: %d in all, %d of them where the ramp is certain", env.model.events[ECN_MARK], certain)
    fail_if(problems, "ECN mark ramps")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def drop_ramp(dut):
    """Lossy packets that are not ECN-capable on a ramp with DROP: each outcome is read
    from the ECN drop counter before the next packet, so the count stays exact. Beyond the
    ramp's end lossy packets always drop, while ECN-capable and lossless ones are kept."""
    env = LtmEnv(dut, seed=402, max_cycles=300_000)
    admission = await bring_up(env, Mode.M2X100G, hold=[1])
    rng = random.Random(402)
    factory = PacketFactory()
    queue = queue_of(1, 4)
    kmin, kmax, pmax, slope = 20, 620, 52000, 87
    lossless_port, lossless_pri = 5, 4
    await admission.apply([(regs.ecn_kmin(queue), kmin), (regs.ecn_kmax(queue), kmax),
                           (regs.ecn_pmax(queue), pmax), (regs.ecn_slope(queue), slope),
                           (regs.ecn_ctrl(queue), regs.ECN_CTRL_DROP | regs.ECN_CTRL_ENABLE),
                           (regs.lossless(lossless_port), 1 << lossless_pri)])
    model = env.model
    outcomes = []
    seen_drops = 0
    while model.occ.queue_shared[queue] < kmax and len(outcomes) < 4_000:
        env.ingress.send(factory.packet(256, port=1, tc=4, src_port=rng.randrange(5), pri=rng.randrange(8)))
        await env.wait_until(env.ingress.idle, 200, "packet sent")
        await env.cycles(COUNTER_SEEN)
        waiting = [packet for packet in model.pending[queue] if packet.pending_drop is not None]
        counted = await admission.counter(regs.CNT_ECN_DROP)
        dropped = counted - seen_drops
        seen_drops = counted
        if waiting:
            packet = waiting[0]
            outcomes.append((packet.probability, bool(dropped)))
            if dropped > 1:
                raise ScoreboardError(f"ECN drop counter rose by {dropped} for one packet")
            model.resolve_drop(packet, bool(dropped))
        elif dropped:
            raise ScoreboardError(f"ECN drop counted for a packet at count {model.occ.queue_shared[queue]}, "
                                  f"below the ramp start {kmin}")

    # Beyond the end: lossy non-capable drop, capable and lossless stay
    before = {name: model.events[name] for name in (ECN_DROP, ECN_MARK, Event.ADMIT)}
    for index in range(12):
        kind = index % 3
        env.ingress.send(factory.packet(256, port=1, tc=4, src_port=lossless_port if kind == 2 else 0,
                                        pri=lossless_pri if kind == 2 else 1, ect=int(kind == 1)))
    await admission.quiet(drain=False, queues="all", groups="all")
    after = {name: model.events[name] - before[name] for name in before}
    env.log.info("beyond the ramp: %s", after)
    if after[ECN_DROP] != 4 or after[ECN_MARK] != 4 or after[Event.ADMIT] != 8:
        raise ScoreboardError(f"model: beyond the ramp {after}, expected 4 drops, 4 marks, 8 admitted")
    hold_classes(env, [1], on=False)
    await admission.quiet(queues="all", groups="all", limit=60_000)

    problems = []
    binomial_check("ECN drops", outcomes, problems, env.log)
    env.log.info("ECN drops: %d packets on the ramp, %d drops counted", len(outcomes), model.events[ECN_DROP])
    fail_if(problems, "ECN drop ramp")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ramp_edges(dut):
    """Counts below the ramp never mark, the ramp end always marks, the probability stops
    at ECN_PMAX, a queue without ENABLE never marks, lossless packets never drop and
    ECN-capable lossless packets are marked."""
    env = LtmEnv(dut, seed=403)
    admission = await bring_up(env, Mode.M2X100G, hold=[0, 1])
    factory = PacketFactory()
    marked_queue, plain_queue = queue_of(0, 0), queue_of(1, 0)
    await admission.apply([(regs.ecn_kmin(marked_queue), 10), (regs.ecn_kmax(marked_queue), 30),
                           (regs.ecn_pmax(marked_queue), 0), (regs.ecn_slope(marked_queue), 65535),
                           (regs.ecn_ctrl(marked_queue), regs.ECN_CTRL_ENABLE | regs.ECN_CTRL_DROP),
                           (regs.ecn_kmin(plain_queue), 0), (regs.ecn_kmax(plain_queue), 0),
                           (regs.ecn_ctrl(plain_queue), 0), (regs.lossless(2), 1)])
    start = env.cycle + 8
    for index in range(40):
        # Lossless packets are ECN-capable from the ramp's end on, so they are marked too
        plans = factory.packet(256, port=0, tc=0, src_port=2 if index % 2 else 0,
                               ect=int(index % 2 == 0 or index >= 32))
        plans += factory.packet(256, port=1, tc=0, src_port=0, ect=1)
        plans[0].not_before = start + SPACING[0] * index
        env.ingress.send(plans)
    await admission.quiet(drain=False, queues="all", groups="all")
    events = env.model.events
    env.log.info("edges: %d marks, %d ECN drops, %d admitted", events[ECN_MARK], events[ECN_DROP],
                 events[Event.ADMIT])
    lossless_marked = sum(1 for packet in env.model.pending[marked_queue] if packet.lossless and packet.ce)
    if events[ECN_DROP] or events[ECN_MARK] != 9 or lossless_marked != 4 or env.model.unresolved():
        raise ScoreboardError(f"model: {events[ECN_MARK]} marks, {events[ECN_DROP]} drops, "
                              f"{len(env.model.unresolved())} unresolved with a zero ECN_PMAX")
    hold_classes(env, [0, 1], on=False)
    await admission.quiet(queues="all", groups="all")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ramp_product_saturates(dut):
    """ECN_SLOPE 65,535 over a ramp of 16,000 cells with ECN_PMAX 100: the product
    (o - ECN_KMIN) x ECN_SLOPE needs 30 bits and the probability must stay at 100 / 65,536
    for counts up to 10,800 cells, in jumbo steps."""
    env = LtmEnv(dut, seed=404, max_cycles=300_000)
    admission = await bring_up(env, Mode.M2X100G, hold=[0])
    factory = PacketFactory()
    queue = queue_of(0, 1)
    await admission.apply([(regs.ecn_kmin(queue), 0), (regs.ecn_kmax(queue), 16_000), (regs.ecn_pmax(queue), 100),
                           (regs.ecn_slope(queue), 65535), (regs.ecn_ctrl(queue), regs.ECN_CTRL_ENABLE)])
    start = env.cycle + 8
    for index in range(SATURATION_PACKETS):
        plans = factory.packet(MAX_PKT_BYTES, port=0, tc=1, src_port=index % 8, ect=1)
        plans[0].not_before = start + (MAX_PKT_CELLS + SPACING[0]) * index
        env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 40_000, "packets sent")
    hold_classes(env, [0], on=False)
    await admission.quiet(queues="all", groups="all", limit=60_000)
    problems = []
    binomial_check("ECN marks at a saturated slope", admission.marks, problems, env.log)
    fail_if(problems, "saturated ECN ramp")
