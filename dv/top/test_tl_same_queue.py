"""Two appends per cycle to one queue, appends meeting pops, lane order and a wrong lane."""
import random

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.model import WRONG_LANE
from ltm_env.params import MODE_4X100G, MODE_8X50G, queue_of
from ltm_env.pins import read
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory, delayed, on_lane
from ltm_env.two_lane import bring_up, quiet

PORT = 2
TC = 5
QUEUE = queue_of(PORT, TC)
SUSTAINED_CYCLES = 600
# Bursts of pairs and the gaps between them, swept so that appends of both lanes land on
# every phase of the port's pops while the queue holds zero, one or two packets
BURSTS = range(1, 4)
GAPS = range(0, 9)
REPEATS = 6


def pair(factory, cycle, lengths=(256, 256), sources=(0, 1)):
    """Two packets to the queue whose first beats are offered in one cycle, one per lane."""
    plans = []
    for length, source in zip(lengths, sources):
        plans += delayed(factory.packet(length, port=PORT, tc=TC, src_port=source, pri=source), cycle)
    return plans


def order_check(env, queue):
    """Packets of the queue left in the order of their last beats, lane 0 first in a cycle."""
    last = {}
    lanes = env.scoreboard.beat_lanes
    for cycle, plan, _, events in env.scoreboard.beat_log:
        if plan.eop:
            last[plan.serial] = (cycle, lanes.get(plan.serial, 0))
    started = [serial for _, _, q, serial, index in env.scoreboard.emit_log if q == queue and index == 0]
    expected = sorted(started, key=lambda serial: last[serial])
    if started != expected:
        first = next(index for index, (a, b) in enumerate(zip(started, expected)) if a != b)
        raise ScoreboardError(f"queue {queue}: packet {started[first]} left at position {first}, "
                              f"append order has {expected[first]} there")
    return len(started)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def two_appends_per_cycle(dut):
    """Both lanes append to one queue every cycle while its port drains at line rate, then
    bursts of pairs with gaps, so that two appends meet a pop of the one-packet queue."""
    env = LtmEnv(dut, seed=131, max_cycles=200_000)
    admission = await bring_up(env, MODE_4X100G)
    env.egress.set_mode("line")
    env.egress.release_delay = (1, 6)
    factory = PacketFactory()

    # Sustained pairs, four packets in for every one out
    start = env.cycle + 4
    for index in range(SUSTAINED_CYCLES):
        env.ingress.send(pair(factory, start + index))
    await env.wait_until(env.ingress.idle, SUSTAINED_CYCLES + 200, "sustained pairs sent")
    same_cycle = sum(1 for serial, lane in env.scoreboard.beat_lanes.items() if lane == 1)
    await quiet(env, admission)

    # Bursts against the drain of a nearly empty queue
    env.egress.set_mode("fast")
    rng = random.Random(131)
    bursts = 0
    for _ in range(REPEATS):
        for burst in BURSTS:
            for gap in GAPS:
                cycle = env.cycle + 4
                for index in range(burst):
                    env.ingress.send(pair(factory, cycle + index))
                await env.wait_until(env.ingress.idle, 200, "burst sent")
                await env.cycles(gap + rng.randrange(2))
                bursts += 1
    await quiet(env, admission)
    count = order_check(env, QUEUE)
    env.log.info("same queue: %d packets left in append order, %d lane-1 packets in the sustained "
                 "part, %d bursts", count, same_cycle, bursts)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def lane_order(dut):
    """Two sources on different lanes into one queue every cycle, with lengths that make
    the decision order differ from the append order. The queue leaves in append order."""
    env = LtmEnv(dut, seed=132, max_cycles=200_000)
    admission = await bring_up(env, MODE_8X50G)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 6)
    factory = PacketFactory()
    rng = random.Random(132)
    start = env.cycle + 4
    for index in range(300):
        lengths = (rng.choice((256, 512, 768, 2048)), rng.choice((64, 256, 1024)))
        sources = (2 * rng.randrange(4), 2 * rng.randrange(4) + 1)
        env.ingress.send(pair(factory, start, lengths, sources))
    await quiet(env, admission)
    count = order_check(env, QUEUE)
    crossings = 0
    first = {}
    last = {}
    for cycle, plan, _, _ in env.scoreboard.beat_log:
        if plan.sop:
            first[plan.serial] = cycle
        if plan.eop:
            last[plan.serial] = cycle
    serials = sorted(last, key=lambda serial: last[serial])
    crossings = sum(1 for a, b in zip(serials, serials[1:]) if first[a] > first[b])
    if not crossings:
        raise ScoreboardError("no packet was appended ahead of one decided before it")
    env.log.info("lane order: %d packets in append order, %d appended ahead of an earlier decision",
                 count, crossings)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def wrong_lane(dut):
    """A packet on the lane of the other parity of its source port is dropped with error
    status and an interrupt, and its cells come back uncharged."""
    env = LtmEnv(dut, seed=133, max_cycles=100_000)
    admission = await bring_up(env, MODE_4X100G)
    env.egress.set_mode("fast")
    factory = PacketFactory()
    enable = (1 << 32) - 1
    await env.apb.write_ok(regs.INT_ENABLE, enable)
    env.int_enable = enable

    for source, lane, length in ((0, 1, 64), (3, 0, 3 * 256), (5, 0, 9216), (6, 1, 700)):
        before = env.model.events[WRONG_LANE]
        env.ingress.send(on_lane(factory.packet(length, port=source % 4, tc=1, src_port=source), lane))
        env.ingress.send(factory.packet(256, port=source % 4, tc=1, src_port=source))
        await env.wait_until(env.ingress.idle, 200, "packets sent")
        if env.model.events[WRONG_LANE] != before + 1:
            raise ScoreboardError(f"source port {source} on lane {lane}: the model saw no wrong lane")
        await env.cycles(8)
        status = await env.apb.read_ok(regs.INT_STATUS)
        irq = read(env.dut.irq)
        if not status & regs.INT_WRONG_LANE or not irq:
            raise ScoreboardError(f"source port {source} on lane {lane}: INT_STATUS 0x{status:x} without "
                                  f"WRONG_LANE (bit 13), irq {irq}")
        await quiet(env, admission)
        await env.apb.write_ok(regs.INT_STATUS, enable)
        env.model.clear_status(enable)
        await env.cycles(4)
        if read(env.dut.irq):
            raise ScoreboardError("irq still high after INT_STATUS was cleared")
    env.log.info("wrong lane: %d packets dropped, the good packets behind them delivered",
                 env.model.events[WRONG_LANE])
