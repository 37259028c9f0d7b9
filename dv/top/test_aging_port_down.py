"""Aging on a port that is taken down while its paused queues hold packets: every packet is
removed once and counted once, as aged if aging popped it before the port went down and as
port down if the drain did, aged or not."""
import random

import cocotb

from ltm_env import regs
from ltm_env.counters import (NUM_QUEUE_COUNTERS, Q_DROP_AGED, Q_DROP_BYTES, Q_DROP_PORT_DOWN, Q_ENQ_BYTES,
                              Q_ENQ_PKTS)
from ltm_env.env import LtmEnv
from ltm_env.maintenance import poll
from ltm_env.params import NUM_CLASSES, Mode, ports_of_mode, queue_of
from ltm_env.sched_model import AgingBounds, SchedSettings
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory

TICK = 64
MAX_LIMIT = 32_767
DECISION_CYCLES = 4
PACKETS_PER_CLASS = 10
LENGTHS = (64, 4_000)
# Classes by what their limit does around the port down
OFF = (0, 1)
NEVER = (2, 3)
DURING = (4, 5)
BEFORE = (6, 7)
# Cycles from the last packet sent to the commit of the limits, from the commit to the port down
# per mode, and from the port down to the first packet of a DURING class that may age
BEFORE_COMMIT = 1_200
BEFORE_DOWN = {Mode.M2X100G: 150, Mode.M8X25G: 600}
DURING_START = 300
POLL_GAP = 4
# Aging pops of a port that is up are one in eight of its slots
MAINTENANCE_SLOTS = 8


class Beats:
    """First and last beat of every packet."""

    def __init__(self, env):
        self.first = {}
        self.last = {}
        on_beat = env.scoreboard.on_beat

        def beat(cycle, plan, cell, events):
            on_beat(cycle, plan, cell, events)
            if plan.sop:
                self.first[plan.serial] = cycle
            if plan.eop:
                self.last[plan.serial] = cycle

        env.scoreboard.on_beat = beat


async def read_counter(env, queue, index):
    low, high = regs.queue_counter(queue, index)
    value = await env.apb.read_ok(low)
    return await env.apb.read_ok(high) << 32 | value


async def watch_removals(env, queue, count, limit):
    """Each drop of Q_PACKETS of a queue with the counter it landed in: a list of (last read
    that counted the packet, first read that did not, cause), causes given in pop order."""
    packets_addr = regs.queue_stats(queue)[0]
    last = await env.apb.read_ok(packets_addr)
    counted = {Q_DROP_AGED: await read_counter(env, queue, Q_DROP_AGED),
               Q_DROP_PORT_DOWN: await read_counter(env, queue, Q_DROP_PORT_DOWN)}
    seen_at = env.cycle
    windows = []
    causes = []
    deadline = env.cycle + limit
    while (len(windows) < count or len(causes) < len(windows)) and env.cycle <= deadline:
        value = await env.apb.read_ok(packets_addr)
        now = env.cycle
        windows += [(seen_at, now)] * (last - value)
        last, seen_at = value, now
        for index in counted:
            value = await read_counter(env, queue, index)
            causes += [index] * (value - counted[index])
            counted[index] = value
        await env.cycles(POLL_GAP)
    return [(before, after, cause) for (before, after), cause in zip(windows, causes)]


async def run_aging_port_down(dut, mode, port, seed):
    env = LtmEnv(dut, seed=seed, max_cycles=80_000)
    settings = SchedSettings(env)
    beats = Beats(env)
    await env.start_and_init()
    await env.bring_up(mode)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    ports = (1 << ports_of_mode(mode)) - 1
    await settings.age_tick(TICK)
    await settings.commit()
    for tc in range(NUM_CLASSES):
        env.link.pause(port, tc, True, env.cycle)
    await env.cycles(8)

    # Every limit is still 0, and no cell is allocated once the packets are in
    rng = random.Random(seed)
    factory = PacketFactory()
    sent = {tc: [] for tc in range(NUM_CLASSES)}
    for _ in range(PACKETS_PER_CLASS):
        for tc in range(NUM_CLASSES):
            length = rng.randint(*LENGTHS)
            plans = factory.packet(length, port=port, tc=tc, src_port=tc, pri=tc)
            sent[tc].append((plans[0].serial, length))
            env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 5_000, "packets sent")
    await env.cycles(16)
    env.ingress.alloc_enabled = False
    done_sending = max(beats.last.values())

    # Limits: classes 6 and 7 aged well before the commit, 4 and 5 aging during the drain
    commit_at = done_sending + BEFORE_COMMIT
    down_at = commit_at + BEFORE_DOWN[mode]
    limits = {tc: 0 for tc in OFF}
    limits.update({tc: MAX_LIMIT for tc in NEVER})
    for tc in DURING:
        first = beats.last[sent[tc][0][0]]
        limits[tc] = (down_at + DURING_START - first) // TICK
    for tc in BEFORE:
        limits[tc] = (commit_at - 4 * TICK - done_sending) // TICK
    for tc, limit in limits.items():
        await settings.age_limit(tc, limit)
    await env.cycles(max(0, commit_at - env.cycle))
    committed = await settings.commit()
    bounds = AgingBounds(TICK, {tc: limit for tc, limit in limits.items() if limit})

    def earliest(serial, tc):
        return bounds.earliest(beats.last[serial], tc)

    def aged_by(serial, tc):
        return bounds.aged_by(beats.first[serial] + DECISION_CYCLES, tc)

    # The queues that age are read last, right before the write that takes the port down
    await env.cycles(max(0, down_at - 40 - env.cycle))
    aged_before = await env.apb.read_ok(regs.counter(regs.CNT_AGED))
    waiting = [await env.apb.read_ok(regs.queue_stats(queue_of(port, tc))[0]) for tc in range(NUM_CLASSES)]
    last_read = env.cycle
    await env.set_port_enable(ports & ~(1 << port))
    down = env.cycle
    # Aging pops in the cycles between the last read and the write, and one already on its way
    spacing = MAINTENANCE_SLOTS * ports_of_mode(mode)
    late_pops = 1 + (down - last_read) // spacing

    # One queue of a DURING class is watched packet by packet during the drain
    watched_tc = DURING[0]
    watched = queue_of(port, watched_tc)
    removals = await watch_removals(env, watched, waiting[watched_tc], 20_000)
    await poll(env, lambda: env.apb.read_ok(regs.PORT_DRAINED), lambda value: (value >> port) & 1, 20_000,
               f"PORT_DRAINED bit {port}")
    drained = env.cycle
    await env.cycles(64)

    problems = []
    aged_total = 0
    removed_before = 0
    rows = []
    for tc in range(NUM_CLASSES):
        queue = queue_of(port, tc)
        counts = [await read_counter(env, queue, index) for index in range(NUM_QUEUE_COUNTERS)]
        packets = await env.apb.read_ok(regs.queue_stats(queue)[0])
        serials = [serial for serial, _ in sent[tc]]
        total_bytes = sum(length for _, length in sent[tc])
        aged, port_down = counts[Q_DROP_AGED], counts[Q_DROP_PORT_DOWN]
        aged_total += aged
        # The drain counts what it removes as port down, so only aging pops before it count as aged
        gone = len(serials) - waiting[tc]
        removed_before += gone
        could_age = sum(1 for serial in serials if limits[tc] and earliest(serial, tc) <= down)
        least, most = gone, min(could_age, gone + late_pops)
        rows.append(f"queue {queue} (AGE_LIMIT {limits[tc]}): {waiting[tc]} waiting at the port down, "
                    f"{aged} aged, {port_down} port down, aged allowed {least} to {most}")
        expected = [0] * NUM_QUEUE_COUNTERS
        expected[Q_ENQ_PKTS] = len(serials)
        expected[Q_ENQ_BYTES] = total_bytes
        expected[Q_DROP_BYTES] = total_bytes
        expected[Q_DROP_AGED] = aged
        expected[Q_DROP_PORT_DOWN] = port_down
        if counts != expected:
            wrong = ", ".join(f"{regs.QUEUE_COUNTER_NAMES[index]} {counts[index]} (expected {expected[index]})"
                              for index in range(NUM_QUEUE_COUNTERS) if counts[index] != expected[index])
            problems.append(f"queue {queue}: {wrong}")
        if aged + port_down != len(serials):
            problems.append(f"queue {queue}: {aged} aged and {port_down} port down of {len(serials)} packets, "
                            f"each must count exactly once")
        if not least <= aged <= most:
            problems.append(f"queue {queue}: {aged} packets counted as aged, expected {least} to {most}")
        if packets:
            problems.append(f"queue {queue} holds {packets} packets with its port drained")

    # The watched queue, packet by packet in pop order
    if len(removals) != waiting[watched_tc]:
        problems.append(f"queue {watched}: {len(removals)} removals seen during the drain, expected "
                        f"{waiting[watched_tc]}")
    first_left = PACKETS_PER_CLASS - waiting[watched_tc]
    watched_rows = []
    for (serial, _), (before, after, cause) in zip(sent[watched_tc][first_left:], removals):
        name = "aged" if cause == Q_DROP_AGED else "port down"
        watched_rows.append(f"packet {serial} removed {before - down} to {after - down} cycles after the "
                            f"port down as {name}, may age from {earliest(serial, watched_tc) - down}, aged by "
                            f"{aged_by(serial, watched_tc) - down}")
        if cause != Q_DROP_PORT_DOWN:
            problems.append(f"queue {watched}: packet {serial} removed by the drain {before - down} to "
                            f"{after - down} cycles after the port down, counted as {name}")

    aged_counter = await env.apb.read_ok(regs.counter(regs.CNT_AGED))
    if aged_counter != aged_total:
        problems.append(f"CNT_AGED {aged_counter}, expected the sum of Q_DROP_AGED, {aged_total}")
    if not aged_before <= aged_counter <= removed_before + late_pops:
        problems.append(f"CNT_AGED {aged_before} before the port down and {aged_counter} after it, with "
                        f"{removed_before} packets aged before the last read")
    env.log.info("%s port %d down at cycle %d (%d after the commit), drained %d cycles later; CNT_AGED %d "
                 "before the port down and %d after:\n  %s\n  %s", mode.name, port, down, down - committed,
                 drained - down, aged_before, aged_counter, "\n  ".join(rows), "\n  ".join(watched_rows))

    # The model frees every packet of the port; the split between the causes is the block's
    await env.finish_flushes(ports=[port])
    env.model.aged += aged_counter
    for tc in range(NUM_CLASSES):
        await settings.age_limit(tc, 0)
    await settings.commit()
    for tc in range(NUM_CLASSES):
        env.link.pause(port, tc, False, env.cycle)
    env.ingress.alloc_enabled = True
    await env.quiet(queues="all", groups="all")

    # Back up, and the port carries traffic again
    await env.set_port_enable(ports)
    for _ in range(20):
        env.ingress.send(factory.packet(rng.randint(*LENGTHS), port=port, tc=rng.randrange(NUM_CLASSES),
                                        src_port=rng.randrange(8), pri=rng.randrange(8)))
    await env.quiet(queues="all", groups="all")
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def aging_on_port_down_8x25g(dut):
    await run_aging_port_down(dut, Mode.M8X25G, port=5, seed=351)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def aging_on_port_down_2x100g(dut):
    await run_aging_port_down(dut, Mode.M2X100G, port=1, seed=352)
