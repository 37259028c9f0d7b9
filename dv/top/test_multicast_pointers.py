"""Multicast and the pools: DR-2, reset in mid-replication, replica ids used up and returned."""
import heapq
import random

import cocotb

from ltm_env.multicast import Saturating, check_ownership, start_multicast
from ltm_env.params import Event, Mode
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import hold_classes
from ltm_env.traffic import PacketFactory, delayed
from test_reset import take_every_pointer

# Releases that the test times itself wait here until it moves them
HELD_RELEASE = 1 << 40
CASE_SPACING = 32
BATCH = 40
# Cycles between single-cell broadcasts to running ports, more than the eight cycles in which
# a port of 8x25G sends one cell
ID_SPACING = 12


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def dr2_last_release_unicast_release_and_drop(dut):
    """Single-cell packets to ports 1 and 2 and unicast ones to port 5 are read and held by
    the egress side. Then, case by case, the first copy of a multicast cell is returned, the
    second (the R-th release) in cycle t, a unicast cell in t + d1 and a discarded beat is
    taken in t + d2, for d1 from -5 to 5 and d2 from -7 to 5. No pointer may be lost or
    handed out twice."""
    env, multicast = await start_multicast(dut, 423, Mode.M8X25G, max_cycles=220_000)
    model = env.model
    factory = PacketFactory()
    env.egress.set_mode("fast")
    env.egress.release_delay = (HELD_RELEASE, HELD_RELEASE)
    combos = [(unicast_at, drop_at) for unicast_at in range(-5, 6) if unicast_at for drop_at in range(-7, 6)]

    for start in range(0, len(combos), BATCH):
        batch = combos[start:start + BATCH]
        plans = []
        for index in range(len(batch)):
            plans += delayed(factory.packet(64, port_mask=0b0110, tc=1, src_port=4, pri=4), env.cycle + 40 * index)
            plans += factory.packet(64, port=5, tc=2, src_port=5, pri=5)
        env.ingress.send(plans)
        await env.wait_until(lambda: env.ingress.idle() and model.idle() and not model.unresolved(),
                             10_000, "batch read by the egress side")
        await env.cycles(32)
        copies = {}
        unicast = []
        for entry in sorted(env.egress.releases):
            _, _, cell, tag = entry
            if (tag >> 10) & 1:
                copies.setdefault(cell, []).append(entry)
            else:
                unicast.append(entry)
        pairs = [entries for entries in copies.values() if len(entries) == 2]
        if len(pairs) < len(batch) or len(unicast) < len(batch):
            raise ScoreboardError(f"{len(pairs)} multicast cells with both copies and {len(unicast)} unicast cells "
                                  f"held for {len(batch)} cases")

        base = env.cycle + 60
        timed = []
        drops = []
        for index, (unicast_at, drop_at) in enumerate(batch):
            last = base + CASE_SPACING * index
            first_copy, last_copy = pairs[index]
            timed.append((last - CASE_SPACING // 2,) + first_copy[1:])
            timed.append((last,) + last_copy[1:])
            timed.append((last + unicast_at,) + unicast[index][1:])
            drops += delayed(factory.packet(64, port=0, tc=0, src_port=1, pri=1, discard=1), last + drop_at)
        env.egress.releases = timed
        heapq.heapify(env.egress.releases)
        env.ingress.send(drops)
        await env.wait_until(lambda: not env.egress.releases and env.ingress.idle(), 5_000, "batch released")
        await env.quiet(queues="all", groups="all")
        await check_ownership(env)
        env.log.info("DR-2 cases %d to %d done", start, start + len(batch) - 1)

    await take_every_pointer(env)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def reset_mid_replication(dut):
    """8x25G: the block is reset while replicas wait in the replicator behind single-cell
    unicast, other replicas are queued or sent, and the egress side holds cells of multicast
    packets partly released. The ingress side drops its pointers and the egress side returns
    nothing (DR-8). After init, multicast runs clean and the pool hands out every pointer
    exactly once."""
    env, multicast = await start_multicast(dut, 426, Mode.M8X25G, max_cycles=220_000)
    model = env.model
    factory = PacketFactory()
    rng = random.Random(426)
    env.egress.set_mode("rate", rate=0.5)
    env.egress.set_mode("hold", [5, 6])
    env.egress.release_delay = (1, 200)
    saturating = Saturating(factory, range(5))
    env.ingress.source = saturating
    for _ in range(12):
        await env.cycles(40)
        saturating.front.append(factory.packet(rng.randint(1, 1500), port_mask=rng.randint(3, 255), tc=4,
                                               src_port=rng.randrange(8), pri=rng.randrange(8)))

    def mid_replication():
        partly = [packet for packet in model.mcast.values()
                  if any(packet.releases) and any(replica.unsent() for replica in packet.replicas)]
        return bool(partly) and model.replicas_waiting() > 0

    await env.wait_until(mid_replication, 4_000, "multicast packets in mid-replication")
    env.log.info("reset with %d multicast packets held, %d replicas waiting, the egress side holding %d cells",
                 len(model.mcast), model.replicas_waiting(), env.egress.holding())
    await env.reset()
    await env.wait_init()
    await env.bring_up(Mode.M8X25G)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 40)
    for _ in range(40):
        env.ingress.send(factory.packet(rng.randint(1, 3000), port_mask=rng.randint(1, 255), tc=rng.randrange(8),
                                        src_port=rng.randrange(8), pri=rng.randrange(8)))
        env.ingress.send(delayed(factory.packet(64, port=rng.randrange(8)), env.cycle + 60))
        await env.cycles(60)
    await multicast.quiet()
    await take_every_pointer(env)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def replica_ids_used_up_and_returned(dut):
    """8x25G with every port paused: lossy broadcasts to all eight ports take eight replica
    ids each, so once NUM_REPLICAS / 8 are queued the next finds too few and is dropped as a
    multicast drop, and so is every later one while the ports stay paused. The replica FIFO
    never fills first, so the broadcasts come back to back. Once the queues drain, more
    broadcasts than there are ids go through one after another, so every id must have come
    back."""
    env, multicast = await start_multicast(dut, 427, Mode.M8X25G, max_cycles=220_000)
    model = env.model
    factory = PacketFactory()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    hold_classes(env, range(8))
    await env.cycles(4)
    fits = model.num_replicas // 8
    extra = 8
    for index in range(fits + extra):
        env.ingress.send(factory.packet(64, port_mask=0xFF, tc=index % 8, src_port=1, pri=1))
    await env.wait_until(env.ingress.idle, 4 * (fits + extra) + 1_000, "broadcasts sent")
    await env.cycles(64)
    await multicast.resolve_by_counter()
    dropped = model.events[Event.MCAST]
    env.log.info("%d broadcasts with all ports paused: %d admitted, %d multicast drops", fits + extra,
                 len(model.decisions) - dropped, dropped)
    if dropped != extra:
        raise ScoreboardError(f"{dropped} multicast drops, expected {extra}: {fits} packets of eight replicas "
                              f"fill {model.num_replicas} replica ids")

    hold_classes(env, range(8), on=False)
    await multicast.quiet()
    for index in range(fits + extra):
        env.ingress.send(delayed(factory.packet(64, port_mask=0xFF, tc=index % 8, src_port=2, pri=2),
                                 env.cycle + ID_SPACING * index))
    await multicast.quiet(limit=ID_SPACING * (fits + extra) + 20_000)
    if model.events[Event.MCAST] != extra:
        raise ScoreboardError(f"{model.events[Event.MCAST] - extra} broadcasts dropped after the ids were "
                              f"returned")
