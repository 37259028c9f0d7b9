"""Multicast replicas on their own queues' ECN ramps, and the egress free count shared by the
replicas a lossy packet keeps."""
import math
import random
from collections import defaultdict

import cocotb

from ltm_env import regs
from ltm_env.counters import QueueCounters
from ltm_env.ecn_draws import fit_offsets
from ltm_env.model import ECN_DROP, ECN_ONE, Beat
from ltm_env.multicast import McastModel, port_list, start_multicast
from ltm_env.params import MAX_PKT_BYTES, Event, Mode, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import Admission, fail_if, first_beat, hold_classes
from ltm_env.traffic import PacketFactory, delayed
from test_ecn import SIGMAS, binomial_check

# Packets at least this far apart, so the count each decision sees is exact
SPACING = (5, 9)
# Cycles from a packet's last beat until its replicas are in their queues
REPLICATED = 32
EGRESS_POLL = 16
# Lane steps from the first cycle after reset to the draw of a first beat accepted there: the
# lanes step at the first edge with rst_n high, and the decision is three cycles after the beat
DRAW_OFFSET = 4


class DeferredBeats:
    """Holds the model's view of the beats while the block decides, so a test can read the
    outcome of each replica's draw from the ports and then replay the beats."""

    def __init__(self, model):
        self.model = model
        self.on_beat = model.on_beat
        self.beats = []
        self.active = False
        model.on_beat = self.beating

    def beating(self, beat, serial=None):
        if self.active:
            self.beats.append((beat, serial))
            return []
        return self.on_beat(beat, serial)

    def replay(self):
        beats, self.beats = self.beats, []
        events = []
        for beat, serial in beats:
            events += self.on_beat(beat, serial)
        return events


class ReplicaMarks:
    """Each replica's mark as egr_ce shows it, with the probability its decision saw."""

    def __init__(self, model):
        self.by_queue = defaultdict(list)
        self.draws = []
        resolve_mark = model.resolve_mark

        def resolving(entry, marked):
            resolve_mark(entry, marked)
            self.by_queue[entry.queue].append((entry.probability, marked))
            # A certain mark is resolved at the admission, before the packet has its serial
            self.draws.append((entry, entry.queue // 8, entry.probability, marked))

        model.resolve_mark = resolving


def check_draws(env, draws, label, problems):
    """The outcomes against the port lanes of the interface's LFSR. Every offset from the
    first beat is tried, and the one the interface gives must explain them all."""
    outcomes = [(first_beat(env, getattr(serial, "serial", serial)) - env.reset_release_cycle, port, probability,
                 happened) for serial, port, probability, happened in draws if 1 < probability < ECN_ONE]
    fits = fit_offsets(outcomes)
    env.log.info("%s: %d outcomes, LFSR lane offsets that explain all of them: %s", label, len(outcomes), fits)
    if DRAW_OFFSET not in fits:
        problems.append(f"{label}: the draws {DRAW_OFFSET} steps after the first beat do not explain the "
                        f"{len(outcomes)} outcomes, offsets {fits} do")


def check_pairs(draws, problems, log):
    """Two replicas of one packet, both on a ramp, are marked together about as often as
    independent draws give: a 4-sigma bound on the count of joint marks."""
    by_packet = defaultdict(list)
    for entry, _, probability, marked in draws:
        if 1 < probability < ECN_ONE:
            by_packet[entry.serial].append((probability / ECN_ONE, marked))
    mean = variance = 0.0
    seen = pairs = 0
    for outcomes in by_packet.values():
        for first in range(len(outcomes)):
            for second in range(first + 1, len(outcomes)):
                joint = outcomes[first][0] * outcomes[second][0]
                mean += joint
                variance += joint * (1 - joint)
                seen += outcomes[first][1] and outcomes[second][1]
                pairs += 1
    sigma = math.sqrt(variance)
    log.info("replica pairs on ramps: %d pairs, %d marked together, mean %.1f, sigma %.1f", pairs, seen, mean, sigma)
    if abs(seen - mean) > SIGMAS * max(sigma, 1.0):
        problems.append(f"replica pairs: {seen} of {pairs} marked together, expected {mean:.1f} +/- "
                        f"{SIGMAS} x {sigma:.1f}")


async def setup(dut, seed, mode, held):
    env, multicast = await start_multicast(dut, seed, mode, max_cycles=250_000)
    admission = Admission(env)
    counters = QueueCounters(env)
    env.egress.set_mode("fast")
    env.scoreboard.keep_logs = True
    hold_classes(env, held)
    await env.cycles(8)
    return env, multicast, admission, counters


def ramp_settings(queue, kmin, kmax, pmax, slope, ctrl):
    return [(regs.ecn_kmin(queue), kmin), (regs.ecn_kmax(queue), kmax), (regs.ecn_pmax(queue), pmax),
            (regs.ecn_slope(queue), slope), (regs.ecn_ctrl(queue), ctrl)]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def replica_mark_ramps(dut):
    """4x50G with every class held: single-cell ECN-capable multicast packets to two to four
    ports, the class-2 queues of ports 0 to 2 on ramps of their own and port 3 without ECN.
    Each replica is marked on its own queue's ramp with the count that queue had, which
    egr_ce shows when the queues drain: a 4-sigma binomial bound per queue, over its ramp and
    each quarter of it, no mark on port 3, joint marks of two replicas as for independent
    draws, and one offset of the port lanes of the interface's LFSR that explains every
    outcome. Per-queue mark counters and CNT_ECN_MARK against the model."""
    env, multicast, admission, counters = await setup(dut, 531, Mode.M4X50G, held=range(4))
    model = env.model
    marks = ReplicaMarks(model)
    rng = random.Random(531)
    factory = PacketFactory()
    tc = 2
    ramps = {queue_of(0, tc): (100, 1100, 32768, 33), queue_of(1, tc): (0, 1400, 65535, 47),
             queue_of(2, tc): (300, 800, 20000, 40)}
    settings = []
    for queue, ramp in ramps.items():
        settings += ramp_settings(queue, *ramp, regs.ECN_CTRL_ENABLE)
    await admission.apply(settings)

    masks = [mask for mask in range(1, 16) if bin(mask).count("1") >= 2]
    plans = []
    cycle = env.cycle + 8
    packets = 2_000
    for _ in range(packets):
        packet = factory.packet(rng.randint(1, 256), port_mask=rng.choice(masks), tc=tc,
                                src_port=rng.randrange(8), pri=rng.randrange(8), ect=1)
        cycle += rng.randint(*SPACING)
        plans += delayed(packet, cycle)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, packets * SPACING[1] + 2_000, "packets sent")
    hold_classes(env, range(4), on=False)
    await multicast.quiet(admission=admission)

    problems = []
    for queue in ramps:
        binomial_check(f"queue {queue} replica marks", marks.by_queue[queue], problems, env.log)
    check_draws(env, marks.draws, "replica marks", problems)
    check_pairs(marks.draws, problems, env.log)
    plain = marks.by_queue.get(queue_of(3, tc), [])
    if plain:
        problems.append(f"queue {queue_of(3, tc)} without ECN has {len(plain)} replicas on a ramp")
    await counters.check(problems, queues=[queue_of(port, tc) for port in range(4)])
    total = sum(len(outcomes) for outcomes in marks.by_queue.values())
    env.log.info("replica marks: %d replicas on a ramp, %d marked, model stats %s", total,
                 sum(1 for outcomes in marks.by_queue.values() for _, marked in outcomes if marked),
                 multicast.stats())
    fail_if(problems, "replica mark ramps")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def replica_drop_ramps(dut):
    """4x50G with every class held: single-cell lossy multicast packets that are not
    ECN-capable. Ports 0 and 1 have drop ramps of their own on class 1, port 2 has none and
    port 3's ramp ends at 0, so it always drops. After each packet the queues' packet counts
    show which replicas were kept, and the model takes the draws from them: a dropped
    replica leaves the packet and counts as an ECN drop on its queue, a packet left with one
    replica is unicast and one left with none is dropped. A 4-sigma binomial bound on the
    drops of each ramp, one offset of the LFSR's port lanes for every outcome, and every
    decision and the per-queue drop counters against the model."""
    env, multicast, admission, counters = await setup(dut, 532, Mode.M4X50G, held=range(4))
    model = env.model
    rng = random.Random(532)
    factory = PacketFactory()
    tc = 1
    ramp_a, ramp_b, plain, always = (queue_of(port, tc) for port in range(4))
    drop_ramps = {ramp_a: (20, 420, 52000, 130), ramp_b: (0, 300, 40000, 133)}
    settings = []
    for queue, ramp in drop_ramps.items():
        settings += ramp_settings(queue, *ramp, regs.ECN_CTRL_DROP)
    settings += ramp_settings(always, 0, 0, 0, 0, regs.ECN_CTRL_DROP)
    await admission.apply(settings)
    deferred = DeferredBeats(model)
    outcomes = defaultdict(list)
    draws = []
    masks = [0b0111] * 6 + [0b0011, 0b1001, 0b1011, 0b0101]
    queues = [ramp_a, ramp_b, plain, always]

    async def packet_counts():
        return {queue: (await env.apb.read_ok(regs.queue_stats(queue)[0])) for queue in queues}

    counts = await packet_counts()
    packets = 0
    while model.occ.queue_shared[ramp_a] < drop_ramps[ramp_a][1] and packets < 1_500:
        mask = rng.choice(masks)
        plans = factory.packet(256, port_mask=mask, tc=tc, src_port=rng.randrange(8), pri=rng.randrange(8))
        deferred.active = True
        env.ingress.send(plans)
        await env.wait_until(env.ingress.idle, 200, "packet sent")
        await env.cycles(REPLICATED)
        seen = await packet_counts()
        kept = {queue for queue in queues if seen[queue] > counts[queue]}
        counts = seen
        deferred.active = False
        probabilities = {}

        def draw(kind, probability, queue):
            probabilities[queue] = probability
            return queue not in kept

        model.replica_ecn_outcome = draw
        deferred.replay()
        model.replica_ecn_outcome = None
        for queue, probability in probabilities.items():
            outcomes[queue].append((probability, queue not in kept))
            draws.append((plans[0].serial, queue // 8, probability, queue not in kept))
        expected = {queue_of(port, tc) for port in port_list(mask)} - {always}
        if kept - expected:
            raise ScoreboardError(f"packet to mask 0x{mask:x}: replicas kept on {sorted(kept)}, the ramps allow "
                                  f"{sorted(expected)}")
        packets += 1
    await multicast.held(queues="all", admission=admission)
    hold_classes(env, range(4), on=False)
    await multicast.quiet(admission=admission)

    problems = []
    for queue in drop_ramps:
        binomial_check(f"queue {queue} replica drops", outcomes[queue], problems, env.log)
    check_draws(env, draws, "replica drops", problems)
    await counters.check(problems, queues=queues)
    env.log.info("replica drops: %d packets, %d dropped whole on the ramps (CNT_ECN_DROP), %d threshold drops, "
                 "model stats %s", packets, model.events[ECN_DROP], model.events[Event.THRESHOLD], multicast.stats())
    fail_if(problems, "replica drop ramps")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def egress_pool_kept_replicas(dut):
    """8x25G with every class held and a small egress pool: lossy multicast packets of one to
    36 cells to two to eight ports, some queues with a dynamic limit, beside lossy unicast.
    EGRESS_USED, polled through the run, never passes EGRESS_POOL, and every kept set, queue
    count and counter matches the model at each quiet point. Lossless multicast then keeps
    every replica past the pool."""
    env, multicast, admission, counters = await setup(dut, 533, Mode.M8X25G, held=range(8))
    model = env.model
    rng = random.Random(533)
    factory = PacketFactory()
    problems = []
    pool = 300
    settings = [(regs.EGRESS_POOL, pool)]
    for queue in range(0, 64, 3):
        settings.append((regs.q_alpha(queue), rng.choice([5, 7, 8])))
    await admission.apply(settings)
    peak = {"used": 0}
    running = {"on": True}

    async def poll():
        while running["on"]:
            used = await env.apb.read_ok(regs.EGRESS_USED)
            peak["used"] = max(peak["used"], used)
            if used > pool and len(problems) < 20:
                problems.append(f"cycle {env.cycle}: EGRESS_USED {used} over EGRESS_POOL {pool} with lossy traffic")
            await env.cycles(EGRESS_POLL)

    poller = cocotb.start_soon(poll())
    rounds = 6
    kept_sizes = defaultdict(int)
    for round_index in range(rounds):
        plans = []
        for _ in range(40):
            mask = rng.randrange(1, 256)
            length = rng.choice([rng.randint(1, 256), rng.randint(257, 2_000), rng.randint(2_000, MAX_PKT_BYTES)])
            plans += factory.packet(length, port_mask=mask, tc=rng.randrange(8), src_port=rng.randrange(8),
                                    pri=rng.randrange(8))
        env.ingress.send(plans)
        await env.wait_until(env.ingress.idle, 20_000, "burst sent")
        running["on"] = False
        await poller
        await multicast.held(queues="all", admission=admission)
        for packet in model.decisions:
            kept_sizes[packet.rcount] += 1
        model.decisions.clear()
        # Drain between rounds so each round starts from an empty pool
        if round_index % 2:
            hold_classes(env, range(8), on=False)
            await multicast.quiet(admission=admission)
            hold_classes(env, range(8))
            await env.cycles(80)
        running["on"] = True
        poller = cocotb.start_soon(poll())
    running["on"] = False
    await poller

    # Lossless multicast keeps every replica, past the egress pool
    src_port, pri = 6, 4
    await admission.apply([(regs.lossless(src_port), 1 << pri)])
    before = model.occ.egress_used()
    for _ in range(6):
        env.ingress.send(factory.packet(20 * 256, port_mask=0xFF, tc=pri, src_port=src_port, pri=pri))
    await env.wait_until(env.ingress.idle, 2_000, "lossless sent")
    await multicast.held(queues="all", admission=admission)
    used = await env.apb.read_ok(regs.EGRESS_USED)
    env.log.info("lossless broadcasts: EGRESS_USED %d, %d before them, pool %d", used, before, pool)
    if used < pool:
        problems.append(f"lossless broadcasts of 20 cells left EGRESS_USED at {used}, below the pool {pool}")
    await counters.check(problems)
    hold_classes(env, range(8), on=False)
    await multicast.quiet(admission=admission)
    env.log.info("egress pool %d: peak EGRESS_USED %d polled, kept replica counts %s, model stats %s", pool,
                 peak["used"], dict(sorted(kept_sizes.items())), multicast.stats())
    fail_if(problems, "egress pool and kept replicas")


@cocotb.test()
async def model_follows_the_interface_example(dut):
    """The multicast model alone on the interface's example: a lossy 4-cell packet to ports
    1, 2, 5 and 6, the queue of port 2 failing its check and the replica on port 5 dropped on
    its ramp, keeps ports 1 and 6 with F_e = 10 and only port 1 with F_e = 7."""
    for free, kept in ((10, [1, 6]), (7, [1])):
        model = McastModel(regs.FULL_NUM_CELLS)
        model.config.mode = Mode.M8X25G
        model.config.port_enable = 0xFF
        tc = 2
        settings = [(regs.EGRESS_POOL, free), (regs.q_alpha(queue_of(2, tc)), 0)]
        settings += ramp_settings(queue_of(5, tc), 0, 0, 0, 0, regs.ECN_CTRL_DROP)
        for addr, value in settings:
            model.register_write(addr, value)
        model.commit()
        cells = list(range(4))
        for cell in cells:
            model.on_alloc(cell)
        events = []
        for index, cell in enumerate(cells):
            events += model.on_beat(Beat(cell=cell, sop=int(index == 0), eop=int(index == 3), length=4 * 256,
                                         tc=tc, port_mask=0b0110_0110))
        queues = [queue for queue in range(64) if model.pending[queue]]
        if events != [Event.ADMIT] or queues != [queue_of(port, tc) for port in kept]:
            raise ScoreboardError(f"F_e = {free}: model gives {events} with packets in queues {queues}, the "
                                  f"interface keeps ports {kept}")
        if model.occ.egress_used() != 4 * len(kept):
            raise ScoreboardError(f"F_e = {free}: egress use {model.occ.egress_used()}, expected {4 * len(kept)}")
