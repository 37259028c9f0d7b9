"""Multicast corner cases: a port down in mid-replication, flushed and aged replicas, masks and replica counts."""
import random

import cocotb

from ltm_env import regs
from ltm_env.maintenance import wait_drained
from ltm_env.model import LOSSLESS_DROP
from ltm_env.multicast import APPEND_LATENCY, Replica, Saturating, check_no_ready_low, start_multicast
from ltm_env.params import Event, Mode, group_of, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import Admission, hold_classes
from ltm_env.traffic import PacketFactory, delayed

# Cycles from a check to the setup phase of the APB read that follows it
APB_MARGIN = 8
AGE_TICK = 64
AGE_LIMIT_TICKS = 6


async def expect(env, addr, expected, what, mask=0xFFFFFFFF):
    value = await env.apb.read_ok(addr) & mask
    if value != expected:
        raise ScoreboardError(f"{what}: read 0x{value:x}, expected 0x{expected:x}")


def mcast_packets(model):
    return sorted(model.mcast.values(), key=lambda packet: packet.pid)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def last_port_down_mid_replication(dut):
    """8x25G, single-cell unicast to ports 0 to 6 every cycle, so the replicas of a packet to
    all eight ports wait in the replicator. Port 7 goes down meanwhile: it does not read as
    drained while its replica waits, the replica is freed inside once appended, every cell
    is freed once after its eighth release, and the port can be enabled again."""
    env, multicast = await start_multicast(dut, 421, Mode.M8X25G)
    model = env.model
    factory = PacketFactory()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    saturating = Saturating(factory, range(7))
    env.ingress.stats.clear()
    env.ingress.source = saturating
    await env.cycles(200)
    saturating.front.append(factory.packet(300, port_mask=0xFF, tc=2, src_port=3, pri=1))
    await env.wait_until(lambda: any(packet.eop_cycle is not None for packet in model.mcast.values()),
                         200, "multicast packet received")
    packet = mcast_packets(model)[0]

    async def not_drained_while_held():
        # Port 7's replica is the last of eight in port order, so it waits for eight spare
        # append cycles; the read is judged only while fewer have passed
        spare = model.spare_cycles(packet.eop_cycle + APPEND_LATENCY, env.cycle + APB_MARGIN)
        if spare >= packet.rcount:
            env.log.info("PORT_DRAINED not checked: %d spare append cycles since the packet ended", spare)
            return 0
        await expect(env, regs.PORT_DRAINED, 0, f"PORT_DRAINED bit 7 while its replica waits ({spare} spare "
                     f"append cycles since the packet ended)", mask=0x80)
        return 1

    await env.cycles(16)
    await env.set_port_enable(0x7F)
    checked = await not_drained_while_held()
    await env.cycles(300)
    checked += await not_drained_while_held()
    sent = [replica.queue // 8 for replica in packet.replicas if replica.emitted]
    env.log.info("replicas sent to ports %s, PORT_DRAINED checked %d times while port 7's replica waited",
                 sent, checked)
    if not checked:
        raise ScoreboardError("the unicast stream left the replicator spare cycles, so the drained rule was "
                              "never checked")
    check_no_ready_low(env, "single-cell unicast beside replication")

    saturating.running = False
    await wait_drained(env, 0x80, 10_000)
    await env.finish_flushes(ports=[7])
    await multicast.quiet()
    if packet.pid in model.mcast:
        raise ScoreboardError(f"multicast packet {packet.serial} still holds cells: releases {packet.releases}")
    await env.set_port_enable(0xFF)
    env.ingress.send(factory.packet(2000, port_mask=0xFF, tc=2, src_port=3, pri=1))
    await multicast.quiet()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def replica_flushed_before_sending(dut):
    """4x50G: multicast packets to ports 0, 1 and 2, class 3 paused on port 1. The replicas of
    ports 0 and 2 leave and come back, then queue 11 is flushed: its replicas are released
    inside with the same tag and each cell is freed at that third release."""
    env, multicast = await start_multicast(dut, 422, Mode.M4X50G)
    model = env.model
    factory = PacketFactory()
    rng = random.Random(422)
    env.egress.set_mode("fast")
    flushed = queue_of(1, 3)
    hold_classes(env, [1], classes=[3])
    await env.cycles(4)
    plans = []
    for index in range(8):
        plans += delayed(factory.packet(rng.randint(1, 9216), port_mask=0b0111, tc=3, src_port=rng.randrange(8),
                                        pri=rng.randrange(8)), env.cycle + 200 * index)
        plans += factory.packet(rng.randint(1, 3000), port=1, tc=3, src_port=2, pri=2)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 5_000, "packets sent")
    await multicast.held()
    waiting = len(model.pending[flushed])
    replicas = sum(1 for entry in model.pending[flushed] if isinstance(entry, Replica))
    if replicas != 8:
        raise ScoreboardError(f"queue {flushed} holds {replicas} replicas, expected 8")

    await env.flush_queue(flushed)
    freed = await env.finish_flushes(queues=[flushed])
    env.log.info("flush of queue %d freed %d cells of %d packets, %d of them replicas", flushed, freed,
                 waiting, replicas)
    if model.mcast:
        raise ScoreboardError(f"multicast packets still held after the flush: "
                              f"{[packet.serial for packet in model.mcast.values()]}")
    await multicast.held(queues="all")

    hold_classes(env, [1], on=False, classes=[3])
    for _ in range(6):
        env.ingress.send(factory.packet(rng.randint(1, 4000), port_mask=0b1111, tc=3, src_port=1, pri=4))
    await multicast.quiet()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def masks_and_replica_counts(dut):
    """4x50G with port 3 disabled: ports taken out of masks, a mask left with one port
    handled as unicast (queue minimum and all), R = 1 and R = 0 by the queue checks, a lossy
    group check failure, and lossless multicast into headroom with every replica kept."""
    env, multicast = await start_multicast(dut, 424, Mode.M4X50G)
    model = env.model
    admission = Admission(env)
    factory = PacketFactory()
    await env.set_port_enable(0b0111)
    env.egress.set_mode("fast")
    env.scoreboard.keep_logs = True

    async def case(name, plans, expected, hold=False, checks=None):
        env.scoreboard.beat_log.clear()
        if hold:
            hold_classes(env, range(8))
        env.ingress.send(plans)
        await env.wait_until(env.ingress.idle, 2_000, f"{name} sent")
        if hold:
            await multicast.held(queues="all", admission=admission)
            if checks is not None:
                checks()
            hold_classes(env, range(8), on=False)
        await multicast.quiet(admission=admission)
        events = [event for _, plan, _, beat_events in env.scoreboard.beat_log if plan.sop
                  for event in beat_events]
        if events != expected:
            raise ScoreboardError(f"{name}: the model gave {events}, the test expects {expected}")
        env.log.info("%s: %s", name, [getattr(event, "name", event) for event in events])

    A, P, D, T = Event.ADMIT, Event.PORT_DOWN, Event.DISCARD, Event.THRESHOLD
    await case("disabled and outside the mode", factory.packet(300, port_mask=0b1_1000), [P])
    await case("no port left wins over discard", factory.packet(64, port_mask=0b1000_1000, discard=1), [P])
    await case("discard", factory.packet(64, port_mask=0b0011, discard=1), [D])
    await case("five ports, three taken out", factory.packet(5000, port_mask=0b0101_1011, tc=6,
                                                               src_port=2, pri=3), [A])

    one_left = queue_of(2, 4)
    await admission.apply([(regs.q_min(one_left), 3)])

    def reserved():
        if model.queue_counts(one_left) != (3, 2):
            raise ScoreboardError(f"queue {one_left} holds {model.queue_counts(one_left)}, expected (3, 2)")

    await case("one port left, as unicast with its minimum", factory.packet(1200, port_mask=0b1100_1100, tc=4),
               [A], hold=True, checks=reserved)

    # Queue 0 x 8 + 5 may take 7 shared cells, queue 1 x 8 + 5 has no limit but a minimum
    single = queue_of(1, 5)
    await admission.apply([(regs.EGRESS_POOL, 1000), (regs.q_alpha(queue_of(0, 5)), 0), (regs.q_min(single), 4)])

    def all_shared():
        if model.queue_counts(single) != (0, 10) or model.queue_counts(queue_of(0, 5)) != (0, 0):
            raise ScoreboardError(f"R = 1: queue {single} holds {model.queue_counts(single)}, expected (0, 10)")

    await case("R = 1 by the queue checks, all shared, mcast clear",
               factory.packet(10 * 256, port_mask=0b0011, tc=5, src_port=6, pri=6), [A], hold=True,
               checks=all_shared)
    await admission.apply([(regs.EGRESS_POOL, 5)])
    await case("R = 0 by the queue checks", factory.packet(10 * 256, port_mask=0b0111, tc=5), [T])

    group = group_of(5, 2)
    await admission.apply([(regs.EGRESS_POOL, env.num_cells), (regs.INGRESS_POOL, 1000), (regs.g_alpha(group), 0),
                           (regs.g_headroom(group), 40)])
    await case("lossy group check fails", factory.packet(10 * 256, port_mask=0b0111, tc=1, src_port=5, pri=2), [T])
    await admission.apply([(regs.lossless(5), 1 << 2), (regs.EGRESS_POOL, 5)])

    def in_headroom():
        if model.group_counts(group) != (0, 0, 10):
            raise ScoreboardError(f"group {group} holds {model.group_counts(group)}, expected (0, 0, 10)")
        counts = [model.queue_counts(queue_of(port, 1)) for port in range(3)]
        if counts != [(0, 10)] * 3:
            raise ScoreboardError(f"lossless replicas: queues hold {counts}, expected 10 shared each")

    await case("lossless, group check fails: headroom, every replica kept",
               factory.packet(10 * 256, port_mask=0b0111, tc=1, src_port=5, pri=2), [A], hold=True,
               checks=in_headroom)
    await case("lossless beyond its headroom", factory.packet(10 * 256, port_mask=0b0111, tc=1, src_port=5, pri=2)
               + factory.packet(36 * 256, port_mask=0b0111, tc=1, src_port=5, pri=2), [A, LOSSLESS_DROP],
               hold=True)
    env.log.info("multicast model: %s", multicast.stats())


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def failed_multicast_packet(dut):
    """A two-cell packet to ports 0 and 1 fails at a first beat after its first cell, and one
    fails on its cell count: the partial chains are freed uncharged with unicast tags, so no
    cell waits for a second release (ownership model)."""
    env, multicast = await start_multicast(dut, 425, Mode.M2X100G)
    factory = PacketFactory()
    env.egress.set_mode("fast")
    plans = factory.packet(400, port_mask=0b11, tc=2, src_port=1, pri=1)[:1]
    plans += factory.packet(64, port=0, tc=2, src_port=1, pri=1)
    plans += factory.packet(3000, port_mask=0b11, tc=3, src_port=2, pri=2, beats=5)
    plans += factory.packet(64, port_mask=0b11, tc=3, src_port=2, pri=2)
    env.ingress.send(plans)
    await multicast.quiet()
    counts = env.model.event_counts()
    if counts[Event.SOP_INSIDE] != 1 or counts[Event.CELL_COUNT] != 1:
        raise ScoreboardError(f"expected one sop-inside and one cell-count error, the model has {counts}")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def replica_aged_in_paused_queue(dut):
    """4x50G: multicast packets to ports 0, 1 and 2 with class 2 paused on port 1. The
    replicas of ports 0 and 2 leave at once, those of port 1 age in their paused queue and
    are removed by the block, released inside with the same tag, each counted as aged, and
    every cell is freed at its third release."""
    env, multicast = await start_multicast(dut, 428, Mode.M4X50G)
    model = env.model
    admission = Admission(env)
    factory = PacketFactory()
    rng = random.Random(428)
    env.egress.set_mode("fast")
    aged_queue = queue_of(1, 2)
    hold_classes(env, [1], classes=[2])
    await admission.apply([(regs.AGE_TICK, AGE_TICK), (regs.age_limit(2), AGE_LIMIT_TICKS)])
    env.ingress.stats.clear()
    plans = []
    for index in range(6):
        plans += delayed(factory.packet(rng.randint(1, 4000), port_mask=0b0111, tc=2, src_port=rng.randrange(8),
                                        pri=rng.randrange(8)), env.cycle + 40 * index)
    plans += factory.packet(rng.randint(1, 2000), port=1, tc=2, src_port=3, pri=3)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 2_000, "packets sent")

    # Every packet of the paused queue will age; one freed early shows up as an allocation
    waiting = list(model.pending[aged_queue])
    for entry in waiting:
        entry.flushed = True
    await env.cycles(AGE_TICK * AGE_LIMIT_TICKS + 512 * (len(waiting) + 1))
    freed = model.settle_flushes()
    model.aged += len(waiting)
    env.log.info("%d packets aged in queue %d, %d of them replicas, %d cells released inside", len(waiting),
                 aged_queue, sum(isinstance(entry, Replica) for entry in waiting), freed)
    await multicast.held(queues="all", admission=admission)
    hold_classes(env, [1], on=False, classes=[2])
    await multicast.quiet(admission=admission)
    check_no_ready_low(env, "replicas aged")
