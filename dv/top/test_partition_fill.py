"""The buffer filled to its partition by lossy and lossless traffic: admission drops before
the allocation port runs dry."""
import random
from collections import deque

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.model import LOSSLESS_DROP
from ltm_env.params import MAX_PKT_BYTES, MAX_PKT_CELLS, Event, Mode, group_of, queue_of
from ltm_env.partition import in_flight_cells, ingress_pool_left
from ltm_env.pfc import PfcMonitor
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.thresholds import bring_up, fail_if, hold_classes
from ltm_env.traffic import PacketFactory

LOSSLESS_GROUPS = [(1, 3), (2, 3), (3, 5), (4, 5)]
LOSSY_GROUPS = [(0, 0), (5, 1), (6, 2)]
HEADROOM = 500
# Packets of random length, then single-cell ones that take the last cells of every pool
RANDOM_PACKETS = 1_100
LOSSLESS_SHARE = 0.2
SMALL_LOSSY = 160
SMALL_LOSSLESS = 40
# Cells the over-committed pool gives beyond NUM_CELLS less the headroom
OVER_COMMIT = 64
FILL_LIMIT = 60_000
# Queue minimums kept full while their queues drain, and the offer to each in cells per cycle
MINIMUM = 400
RESERVED_RATE = 0.3
# Releases the egress agent can have waiting, with its default delays of up to 16 cycles
RELEASES_PENDING = 32


class AllocWatch:
    """First cycle in which alloc_valid was low while the ingress side asked, and the first
    drop of each kind."""

    def __init__(self, env):
        self.env = env
        self.first_dry = None
        self.first_drop = {}
        ingress = env.ingress
        sample = ingress.sample
        on_beat = env.scoreboard.on_beat

        def sampling(cycle):
            idle = ingress.stats.alloc_idle
            sample(cycle)
            if ingress.stats.alloc_idle > idle and self.first_dry is None:
                self.first_dry = cycle

        def beating(cycle, plan, cell, events):
            on_beat(cycle, plan, cell, events)
            for event in events:
                if event in (Event.THRESHOLD, LOSSLESS_DROP):
                    self.first_drop.setdefault(event, cycle)

        ingress.sample = sampling
        env.scoreboard.on_beat = beating


def traffic(factory, rng, count, lossless_share, lengths):
    plans = []
    for _ in range(count):
        if rng.random() < lossless_share:
            src_port, pri = rng.choice(LOSSLESS_GROUPS)
            tc = pri
        else:
            src_port, pri = rng.choice(LOSSY_GROUPS)
            tc = rng.randrange(8)
        plans += factory.packet(rng.randint(*lengths), port=rng.randrange(2), tc=tc, src_port=src_port, pri=pri)
    return plans


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def fill_to_partition(dut):
    """2x100G with every class held, no queue minimums, four lossless groups with headroom
    and the ingress pool as large as the partition allows. Lossy and lossless traffic fills
    the pool and the headroom to the last cell: both kinds are dropped, every decision
    matches the model and alloc_valid is never low. Then the pool is committed above the
    partition, where the allocation port must run dry, which shows the watch can see it."""
    env = LtmEnv(dut, seed=521, max_cycles=250_000)
    admission = await bring_up(env, Mode.M2X100G, hold=[0, 1])
    monitor = PfcMonitor(env)
    watch = AllocWatch(env)
    rng = random.Random(521)
    factory = PacketFactory()
    model = env.model
    headroom = HEADROOM * len(LOSSLESS_GROUPS)
    in_flight = in_flight_cells(env.ingress)
    pool = ingress_pool_left(env.num_cells, headroom, in_flight)
    settings = [(regs.EGRESS_POOL, env.num_cells), (regs.INGRESS_POOL, pool)]
    for src_port, pri in LOSSLESS_GROUPS:
        group = group_of(src_port, pri)
        settings += [(regs.g_alpha(group), 0), (regs.g_headroom(group), HEADROOM)]
    for src_port in {src_port for src_port, _ in LOSSLESS_GROUPS}:
        mask = sum(1 << pri for port, pri in LOSSLESS_GROUPS if port == src_port)
        settings.append((regs.lossless(src_port), mask))
    settings.append((regs.g_alpha(group_of(*LOSSY_GROUPS[1])), 7))
    await admission.apply(settings)
    env.ingress.stats.clear()

    env.ingress.send(traffic(factory, rng, RANDOM_PACKETS, LOSSLESS_SHARE, (64, MAX_PKT_BYTES)))
    await admission.quiet(drain=False, queues="all", groups="all", limit=FILL_LIMIT)
    env.ingress.send(traffic(factory, rng, SMALL_LOSSY, 0.0, (64, 256)))
    for src_port, pri in LOSSLESS_GROUPS:
        for _ in range(SMALL_LOSSLESS):
            env.ingress.send(factory.packet(64, port=rng.randrange(2), tc=pri, src_port=src_port, pri=pri))
    await admission.quiet(drain=False, queues="all", groups="all", limit=FILL_LIMIT)

    problems = []
    occ = model.occ
    free = await env.apb.read_ok(regs.FREE_CELLS)
    used_headroom = sum(occ.group_headroom)
    env.log.info("filled: ingress pool %d of %d, headroom %d of %d, %d free cells, %d held by the ingress "
                 "side, %d threshold and %d lossless drops, alloc_valid low in %d cycles", occ.ingress_used(), pool,
                 used_headroom, headroom, free, len(env.ingress.held), model.events[Event.THRESHOLD],
                 model.events[LOSSLESS_DROP], env.ingress.stats.alloc_idle)
    if occ.ingress_used() != pool or used_headroom != headroom:
        problems.append(f"setup: pool {occ.ingress_used()} of {pool} and headroom {used_headroom} of {headroom} "
                        f"used, the traffic did not fill the partition")
    if not model.events[Event.THRESHOLD] or not model.events[LOSSLESS_DROP]:
        problems.append("setup: no threshold or no lossless drop")
    if env.ingress.stats.alloc_idle:
        problems.append(f"alloc_valid low in {env.ingress.stats.alloc_idle} cycles from cycle {watch.first_dry}, "
                        f"first drops {watch.first_drop}, with the partition kept")

    # Over the partition: the allocation port runs dry and the ingress side waits
    await admission.apply([(regs.INGRESS_POOL, env.num_cells - headroom + OVER_COMMIT)])
    env.ingress.stats.clear()
    watch.first_dry = None
    env.ingress.send(traffic(factory, rng, OVER_COMMIT + in_flight, 0.0, (64, 256)))
    await env.wait_until(lambda: env.ingress.stats.alloc_idle > 64 or env.ingress.idle(), 4_000,
                         "allocation port dry or traffic sent")
    dry = env.ingress.stats.alloc_idle
    env.log.info("pool committed %d cells over the partition: alloc_valid low in %d cycles from cycle %s",
                 OVER_COMMIT + in_flight, dry, watch.first_dry)
    if not dry:
        problems.append(f"alloc_valid never low with the pool {OVER_COMMIT + in_flight} cells over the partition")
    else:
        model.set_status("POOL_EXHAUSTED")
    hold_classes(env, [0, 1], on=False)
    await admission.quiet(queues="all", groups="all", limit=FILL_LIMIT)
    fail_if(problems + monitor.problems, "buffer filled to the partition")


class Mixed:
    """Planned packets in random turns with a paced source, until both are done."""

    def __init__(self, rng, plans, paced):
        self.rng = rng
        self.packets = deque(plans)
        self.paced = paced

    def __iter__(self):
        return self

    def __next__(self):
        if self.packets and (self.rng.random() < 0.5 or self.paced.stopped):
            return self.packets.popleft()
        if self.paced.stopped:
            raise StopIteration
        return next(self.paced)


def packets(plans):
    """Beat plans split into packets."""
    grouped = []
    for plan in plans:
        if plan.sop:
            grouped.append([])
        grouped[-1].append(plan)
    return grouped


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def fill_with_minimums_draining(dut):
    """2x100G with queue minimums: four queues of classes 0 and 1 are kept at their minimum
    by single-cell packets while they drain, so pops keep restoring their reserved room while
    the egress side still holds the popped cells. The other classes are held, and lossy and
    lossless traffic fills the ingress pool and the headroom. The partition takes the
    in-flight term with T at its largest value: alloc_valid is never low."""
    env = LtmEnv(dut, seed=522, max_cycles=300_000)
    admission = await bring_up(env, Mode.M2X100G, hold=[])
    held_classes = range(2, 8)
    hold_classes(env, [0, 1], classes=held_classes)
    monitor = PfcMonitor(env)
    watch = AllocWatch(env)
    rng = random.Random(522)
    factory = PacketFactory()
    model = env.model
    reserved = [queue_of(port, tc) for port in (0, 1) for tc in (0, 1)]
    headroom = HEADROOM * len(LOSSLESS_GROUPS)
    minimums = MINIMUM * len(reserved)
    egress_held = sum(env.model.config.credit_depth[:2]) + RELEASES_PENDING
    in_flight = in_flight_cells(env.ingress, reserved_ports=2, mode=Mode.M2X100G, egress_held=egress_held)
    pool = ingress_pool_left(env.num_cells, headroom, in_flight, queue_minimums=minimums)
    settings = [(regs.EGRESS_POOL, env.num_cells), (regs.INGRESS_POOL, pool)]
    settings += [(regs.q_min(queue), MINIMUM) for queue in reserved]
    for src_port, pri in LOSSLESS_GROUPS:
        group = group_of(src_port, pri)
        settings += [(regs.g_alpha(group), 0), (regs.g_headroom(group), HEADROOM)]
    for src_port in {src_port for src_port, _ in LOSSLESS_GROUPS}:
        mask = sum(1 << pri for port, pri in LOSSLESS_GROUPS if port == src_port)
        settings.append((regs.lossless(src_port), mask))
    await admission.apply(settings)
    env.log.info("partition: %d cells of minimums, pool %d, headroom %d, in flight %d (egress side holds up to %d)",
                 minimums, pool, headroom, in_flight, egress_held)
    env.ingress.stats.clear()

    # Single-cell packets keep the reserved queues at their minimum, so none takes a shared cell
    paced = PacedSource(env, seed=523)
    for index, queue in enumerate(reserved):
        paced.add(queue // 8, queue % 8, RESERVED_RATE, MINIMUM, (64, 256), src_port=6 + index % 2, pri=6)
    plans = packets(traffic(factory, rng, RANDOM_PACKETS, LOSSLESS_SHARE, (64, MAX_PKT_BYTES))
                    + traffic(factory, rng, SMALL_LOSSY, 0.0, (64, 256)))
    for plan in (plan for packet in plans for plan in packet):
        plan.tc = max(plan.tc, 2)
    source = Mixed(rng, plans, paced)
    env.ingress.source = source
    await env.wait_until(lambda: not source.packets, 200_000, "held traffic sent")
    await env.cycles(2_000)
    paced.stopped = True
    await admission.quiet(drain=False, queues="all", groups="all", limit=FILL_LIMIT)

    problems = []
    occ = model.occ
    env.log.info("filled with minimums: ingress pool %d of %d, headroom %d of %d, %d threshold and %d lossless "
                 "drops, %d reserved packets sent, alloc_valid low in %d cycles", occ.ingress_used(), pool,
                 sum(occ.group_headroom), headroom, model.events[Event.THRESHOLD], model.events[LOSSLESS_DROP],
                 sum(flow.offered_packets for flow in paced.flows), env.ingress.stats.alloc_idle)
    if occ.ingress_used() < pool - MAX_PKT_CELLS or not model.events[Event.THRESHOLD]:
        problems.append(f"setup: pool {occ.ingress_used()} of {pool} used, {model.events[Event.THRESHOLD]} "
                        f"threshold drops")
    if env.ingress.stats.alloc_idle:
        problems.append(f"alloc_valid low in {env.ingress.stats.alloc_idle} cycles from cycle {watch.first_dry}, "
                        f"first drops {watch.first_drop}, with the partition kept")
    hold_classes(env, [0, 1], on=False, classes=held_classes)
    await admission.quiet(queues="all", groups="all", limit=FILL_LIMIT)
    fail_if(problems + monitor.problems, "buffer filled with queue minimums draining")
