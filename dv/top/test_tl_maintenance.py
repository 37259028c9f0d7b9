"""Flush, port down, aging and the watchdog in one half of the two-lane build while both lanes append,
and the multicast hold with the maintenance walkers of both halves."""
import random

import cocotb

from ltm_env import regs
from ltm_env.counters import QueueCounters, wd_bit
from ltm_env.env import LtmEnv
from ltm_env.maintenance import (FreedEarly, free_queue, poll, start_flush, wait_drained,
                                 wait_flush_done)
from ltm_env.multicast import send_within_egress_pool, start_multicast
from ltm_env.params import Mode, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sched_model import SchedSettings
from ltm_env.sources import PacedSource
from ltm_env.thresholds import bring_up, hold_classes
from ltm_env.traffic import PacketFactory

# Breakout codes keep their values: 2 is 8x50G in the two-lane build
MODE_8X50G = Mode(2)
# Both halves keep sending while the other one is maintained
HALF_ZERO_PORT, HALF_ONE_PORT = 2, 3
FLUSH_LIMIT = 20_000


class PortCells:
    def __init__(self, env):
        self.cells = [0] * 8
        on_emit = env.scoreboard.on_emit

        def counted(cycle, port, cell, sop, eop, length, tc, ce, tag):
            self.cells[port] += 1
            return on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)

        env.scoreboard.on_emit = counted


def both_lanes(source, port, tc, rate, cap, lengths):
    """Two flows into one queue, from an even and an odd ingress port."""
    return [source.add(port, tc, rate=rate / 2, cap=cap, lengths=lengths, src_port=src_port, pri=tc)
            for src_port in (tc % 8 & ~1, tc % 8 | 1)]


async def start(dut, seed):
    env = LtmEnv(dut, seed=seed, max_cycles=300_000)
    await env.start_and_init()
    await env.bring_up(MODE_8X50G)
    return env


async def wd_status(env):
    return await env.apb.read_ok(regs.WD_STATUS_LO) | (await env.apb.read_ok(regs.WD_STATUS_HI) << 32)


async def rate_of(env, counter, port, cycles):
    before, start_cycle = counter.cells[port], env.cycle
    await env.cycles(cycles)
    return (counter.cells[port] - before) / (env.cycle - start_cycle)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def flush_in_one_half(dut):
    """Queue 27 (port 3, half 1) is flushed with its port out of credit while both lanes append
    to it and to port 2 (half 0). The packets already scheduled still leave, every other packet
    of the queue is freed, and port 2 keeps sending throughout."""
    env = await start(dut, 621)
    freed_early = FreedEarly(env)
    counter = PortCells(env)
    rng = random.Random(621)
    factory = PacketFactory()
    flushed = queue_of(HALF_ONE_PORT, 3)
    env.egress.set_mode("hold", [HALF_ONE_PORT])
    env.egress.set_mode("fast", [HALF_ZERO_PORT])
    env.egress.release_delay = (1, 24)
    for round_index in range(3):
        plans = []
        for index in range(24):
            plans += factory.packet(rng.randint(1, 2000), port=HALF_ONE_PORT, tc=3, src_port=index % 2 + 4, pri=5)
            plans += factory.packet(rng.randint(1, 9216), port=HALF_ZERO_PORT, tc=rng.randrange(8),
                                    src_port=rng.randrange(8), pri=rng.randrange(8))
        env.ingress.send(plans)
        await env.wait_until(env.ingress.idle, 10_000, "packets sent")
        await env.cycles(200)
        packets, _, _ = await env.apb.read_stats_queue(flushed)
        env.model.sync_pops(flushed, packets)
        scheduled = sum(1 for packet in env.model.pending[flushed] if packet.popped)
        waiting = len(env.model.pending[flushed])
        freed_early.queues.add(flushed)
        sent_before = counter.cells[HALF_ZERO_PORT]
        await start_flush(env, flushed)
        await wait_flush_done(env, flushed, FLUSH_LIMIT)
        free_queue(env.model, flushed, keep=scheduled)
        freed_early.queues.discard(flushed)
        env.log.info("round %d: %d of %d packets of queue %d scheduled before the flush, port %d sent %d cells "
                     "meanwhile", round_index, scheduled, waiting, flushed, HALF_ZERO_PORT,
                     counter.cells[HALF_ZERO_PORT] - sent_before)
        await env.quiet(drain=False, queues=[flushed], groups="touched")
        env.egress.set_mode("fast", [HALF_ONE_PORT])
        await env.quiet(queues="all", groups="all")
        env.egress.set_mode("hold", [HALF_ONE_PORT])


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def port_down_in_one_half(dut):
    """Port 3 (half 1) goes down under traffic from both lanes and comes back once drained, while
    port 2 (half 0) keeps its rate."""
    env = await start(dut, 622)
    counter = PortCells(env)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    source = PacedSource(env, seed=622)
    for tc in (1, 4):
        both_lanes(source, HALF_ONE_PORT, tc, rate=0.15, cap=200, lengths=(64, 9216))
        both_lanes(source, HALF_ZERO_PORT, tc, rate=0.15, cap=200, lengths=(64, 9216))
    env.ingress.source = source
    await env.cycles(3_000)
    before = await rate_of(env, counter, HALF_ZERO_PORT, 3_000)
    await env.set_port_enable(0xFF & ~(1 << HALF_ONE_PORT))
    during = await rate_of(env, counter, HALF_ZERO_PORT, 2_000)
    for flow in source.flows:
        if flow.port == HALF_ONE_PORT:
            flow.enabled = False
    await wait_drained(env, 1 << HALF_ONE_PORT, FLUSH_LIMIT)
    await env.finish_flushes(ports=[HALF_ONE_PORT])
    await env.set_port_enable(0xFF)
    for flow in source.flows:
        flow.enabled = True
    await env.cycles(3_000)
    source.stopped = True
    await env.quiet(queues="all", groups="all", limit=60_000)
    env.log.info("port %d: %.4f cells per cycle before the port down of port %d, %.4f during it", HALF_ZERO_PORT,
                 before, HALF_ONE_PORT, during)
    if during < 0.98 * before:
        raise ScoreboardError(f"port {HALF_ZERO_PORT} fell from {before:.4f} to {during:.4f} cells per cycle while "
                              f"port {HALF_ONE_PORT} of the other half went down")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def aging_in_one_half(dut):
    """Class 5 of port 5 (half 1) is paused with packets from both lanes waiting, and every one
    of them ages out. Each is counted as aged, its cells are freed, and port 4 (half 0) keeps
    sending."""
    env = await start(dut, 623)
    settings = SchedSettings(env)
    freed_early = FreedEarly(env)
    factory = PacketFactory()
    port, tc = 5, 5
    aged_queue = queue_of(port, tc)
    env.egress.set_mode("fast")
    await settings.age_tick(64)
    await settings.age_limit(tc, 6)
    await settings.commit()
    hold_classes(env, [port], classes=[tc])
    aged_before = await env.apb.read_ok(regs.counter(regs.CNT_AGED))
    plans = []
    for index in range(30):
        plans += factory.packet(64 + 300 * (index % 7), port=port, tc=tc, src_port=index % 8, pri=tc)
        plans += factory.packet(64 + 500 * (index % 5), port=4, tc=index % 4, src_port=(index + 1) % 8, pri=1)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 10_000, "packets sent")
    freed_early.queues.add(aged_queue)
    await poll(env, lambda: env.apb.read_ok(regs.queue_stats(aged_queue)[0]), lambda packets: packets == 0, 20_000,
               f"queue {aged_queue} aged out")
    env.model.aged += free_queue(env.model, aged_queue)
    freed_early.queues.discard(aged_queue)
    aged = await env.apb.read_ok(regs.counter(regs.CNT_AGED)) - aged_before
    hold_classes(env, [port], on=False, classes=[tc])
    await env.quiet(queues="all", groups="all")
    if aged != 30:
        raise ScoreboardError(f"CNT_AGED rose by {aged}, the case ages 30 packets")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def watchdog_in_one_half(dut):
    """A pause storm on class 3 of port 7 (half 1), its packets from both lanes, while port 6
    (half 0) sends. The storm's queue is drained by maintenance pops, its arrivals are dropped,
    and it recovers once the pause has been clear for WD_RESTORE cycles."""
    env = LtmEnv(dut, seed=624, max_cycles=300_000)
    admission = await bring_up(env, MODE_8X50G)
    counters = QueueCounters(env)
    freed_early = FreedEarly(env)
    factory = PacketFactory()
    port, tc = 7, 3
    storm_queue = queue_of(port, tc)
    storm_bit = 1 << wd_bit(port, tc)
    await admission.apply([(regs.lossless(src_port), 1 << tc) for src_port in (2, 3, port)])
    await counters.wd_write(regs.WD_TIMEOUT, 2_000)
    await counters.wd_write(regs.WD_RESTORE, 500)
    await admission.commit()
    env.egress.set_mode("fast")
    env.link.pause(port, tc, True, env.cycle)
    for index in range(12):
        env.ingress.send(factory.packet(1500, port=port, tc=tc, src_port=2 + index % 2, pri=tc))
        env.ingress.send(factory.packet(700, port=6, tc=index % 8, src_port=index % 8, pri=0))
    await env.wait_until(env.ingress.idle, 10_000, "packets sent")
    freed_early.queues.add(storm_queue)
    await poll(env, lambda: wd_status(env), lambda value: value & storm_bit, 5_000, "storm of the paused class")
    counters.storm_begins(storm_queue)
    for index in range(6):
        env.ingress.send(factory.packet(1500, port=port, tc=tc, src_port=2 + index % 2, pri=tc))
    await poll(env, lambda: env.apb.read_ok(regs.queue_stats(storm_queue)[0]), lambda packets: packets == 0, 10_000,
               f"queue {storm_queue} drained in the storm")
    await env.wait_until(env.ingress.idle, 10_000, "storm arrivals sent")
    await env.cycles(200)
    free_queue(env.model, storm_queue)
    freed_early.queues.discard(storm_queue)
    env.link.pause(port, tc, False, env.cycle)
    await poll(env, lambda: wd_status(env), lambda value: not value & storm_bit, 5_000, "storm ended")
    counters.storm_ends(storm_queue)
    problems = []
    try:
        await admission.quiet(queues="all", groups="all")
    except ScoreboardError as error:
        problems.append(str(error))
    problems += counters.cross_check()
    await counters.check(problems)
    if counters.wd_drops != 6:
        problems.append(f"model: {counters.wd_drops} watchdog drops, the case sends 6 in the storm")
    if problems:
        raise ScoreboardError("watchdog in one half:\n  " + "\n  ".join(problems))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def multicast_hold_both_walkers(dut):
    """Held multicast replicas on ports 2 (half 0) and 3 (half 1) are flushed together while
    multicast to ports 4 to 7 is released on both lanes in every cycle it can be. The counted
    releases of both maintenance walkers must get through under the multicast hold, so both
    flushes finish and every cell is freed once."""
    env, multicast = await start_multicast(dut, 625, MODE_8X50G)
    rng = random.Random(625)
    factory = PacketFactory()
    held = [queue_of(2, 3), queue_of(3, 3)]
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 1)
    hold_classes(env, [2, 3], classes=[3])
    await env.cycles(4)
    plans = []
    for _ in range(16):
        plans += factory.packet(rng.randint(256, 9216), port_mask=0x0C, tc=3, src_port=rng.randrange(8),
                                pri=rng.randrange(8))
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 10_000, "held multicast sent")
    await multicast.held()

    # On the reduced build the stream waits for room in the egress pool. Its backlog does not
    # fit there, and at the pool's edge lossy multicast keeps replicas by pops the model sees late.
    stream = []
    for _ in range(120):
        stream.append(factory.packet(rng.choice([256, 4096, 9216]), port_mask=0xF0, tc=1,
                                     src_port=rng.randrange(8), pri=1))
    gate = send_within_egress_pool(env, stream)
    await env.cycles(500)
    for queue in held:
        await env.flush_queue(queue)
    start_cycle = env.cycle
    await env.finish_flushes(queues=held, limit=FLUSH_LIMIT)
    env.log.info("flushes of queues %s in both halves done %d cycles after they started", held,
                 env.cycle - start_cycle)
    hold_classes(env, [2, 3], on=False, classes=[3])
    await multicast.quiet()
    if gate is not None:
        env.log.info("stream held back for room in the egress pool in %d calls", gate.held_back)
    if env.model.mcast:
        raise ScoreboardError(f"multicast packets still held: {[packet.serial for packet in env.model.mcast.values()]}")
