"""Replica ids and the side FIFOs of both lanes of the two-lane build run deep, and a reset with them deep."""
import random

import cocotb

from ltm_env import regs
from ltm_env.hooks import CycleHooks
from ltm_env.model import STATUS_BIT
from ltm_env.multicast import num_replicas, start_multicast
from ltm_env.params import MODE_8X50G, NUM_PORTS, Event, group_of
from ltm_env.thresholds import fail_if, hold_classes
from ltm_env.traffic import PacketFactory
from test_tl_reset import reset_with_pulses

FRAME_BYTES = 64
BROADCAST = 0xFF
BROADCAST_TC = 2
BROADCAST_PRI = 6
# One ingress port on each lane
SOURCES = (4, 5)
# Cycles from a first beat until the event counters show its packet, with margin
EVENT_SETTLE = 8
# Cycles after the last broadcast is in, so that both side FIFOs still hold hundreds of packets
FIFO_DEEP_CYCLES = 64
EARLY_STATUS = (1 << STATUS_BIT["REL_EARLY"]) | (1 << STATUS_BIT["CREDIT_EARLY"])


def broadcasts(factory, count):
    plans = []
    for index in range(count):
        plans += factory.packet(FRAME_BYTES, port_mask=BROADCAST, tc=BROADCAST_TC, src_port=SOURCES[index % 2],
                                pri=BROADCAST_PRI)
    return plans


async def ids_used(env):
    return await env.apb.read_ok(regs.MC_IDS_USED) & regs.MC_IDS_FIELD_MASK


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def every_id_taken_by_broadcasts(dut):
    """8x50G with every port paused: single-cell broadcasts on both lanes in every cycle, as
    many as there are replica ids over eight. Each lane's side FIFO fills far faster than its
    replicator appends, every id is taken, and the model admits them all. One more broadcast
    on each lane then finds no id and is dropped as the model says, and once the pause ends
    every replica leaves and every id comes back."""
    env, multicast = await start_multicast(dut, 681, MODE_8X50G, max_cycles=120_000)
    model = env.model
    factory = PacketFactory()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    hold_classes(env, range(NUM_PORTS))
    await env.cycles(4)
    total_ids = num_replicas(env.num_cells)
    packets = total_ids // NUM_PORTS
    env.ingress.stats.clear()
    env.ingress.send(broadcasts(factory, packets))
    await env.wait_until(env.ingress.idle, packets + 2_000, "broadcasts sent")
    await env.cycles(EVENT_SETTLE)

    problems = []
    drops = await env.apb.read_ok(regs.counter(Event.MCAST))
    used = await ids_used(env)
    expected_used = total_ids - NUM_PORTS * model.events[Event.MCAST]
    env.log.info("%d broadcasts to paused ports: %d multicast drops (model %d), MC_IDS_USED %d", packets, drops,
                 model.events[Event.MCAST], used)
    if model.events[Event.MCAST]:
        problems.append(f"the model drops {model.events[Event.MCAST]} broadcasts, so not every id is taken")
    if drops != model.events[Event.MCAST]:
        problems.append(f"CNT_MCAST {drops}, the model drops {model.events[Event.MCAST]}")
    if used != expected_used:
        problems.append(f"MC_IDS_USED {used}, expected {expected_used}")
    if env.ingress.stats.ready_low:
        problems.append(f"enq_ready low in {env.ingress.stats.ready_low} cycles")

    # No id left for one more on each lane
    env.ingress.send(broadcasts(factory, 2))
    await env.wait_until(env.ingress.idle, 200, "last broadcasts sent")
    await env.cycles(EVENT_SETTLE)
    drops = await env.apb.read_ok(regs.counter(Event.MCAST))
    env.log.info("two more broadcasts: CNT_MCAST %d, the model drops %d", drops, model.events[Event.MCAST])
    if model.events[Event.MCAST] != 2:
        problems.append(f"the model drops {model.events[Event.MCAST]} of the two broadcasts beyond the ids, "
                        f"expected both")
    if drops != model.events[Event.MCAST]:
        problems.append(f"CNT_MCAST {drops}, the model drops {model.events[Event.MCAST]}")
    fail_if(problems, "every id taken")

    hold_classes(env, range(NUM_PORTS), on=False)
    await multicast.quiet(limit=40_000)
    used = await ids_used(env)
    if used:
        fail_if([f"MC_IDS_USED {used} after every replica left"], "every id taken")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def reset_with_side_fifos_deep(dut):
    """8x50G with every port paused: broadcasts on both lanes fill both side FIFOs, and the
    block is reset while they are deep, with accesses on every port from the first cycle after
    it. The id registers read their reset values, and broadcasts after it are admitted and
    leave."""
    env, multicast = await start_multicast(dut, 682, MODE_8X50G, max_cycles=120_000)
    factory = PacketFactory()
    rng = random.Random(682)
    hooks = CycleHooks(env)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    hold_classes(env, range(NUM_PORTS))
    await env.cycles(4)
    packets = num_replicas(env.num_cells) // NUM_PORTS // 2
    env.ingress.send(broadcasts(factory, packets))
    await env.wait_until(env.ingress.idle, packets + 2_000, "broadcasts sent")
    await env.cycles(FIFO_DEEP_CYCLES)

    hold_classes(env, range(NUM_PORTS), on=False)
    await reset_with_pulses(env, hooks, rng, EARLY_STATUS, "reset with the side FIFOs deep")
    await env.quiet(queues="all", groups="all")
    await env.apb.write_ok(regs.INT_STATUS, regs.INT_STATUS_MASK)
    env.model.clear_status(regs.INT_STATUS_MASK)
    problems = []
    total_ids = num_replicas(env.num_cells)
    for what, addr, want in (("MC_ID_POOL", regs.MC_ID_POOL, total_ids), ("MC_IDS_USED", regs.MC_IDS_USED, 0)):
        seen = await env.apb.read_ok(addr)
        if seen != want:
            problems.append(f"{what} after reset: read {seen}, expected {want}")
    for group in (group_of(SOURCES[0], BROADCAST_PRI), group_of(SOURCES[1], BROADCAST_PRI)):
        seen = await env.apb.read_ok(regs.g_mc_ids_used(group))
        if seen:
            problems.append(f"G_MC_IDS_USED of group {group} after reset: read 0x{seen:x}, expected 0")
    fail_if(problems, "reset with the side FIFOs deep")

    await env.bring_up(MODE_8X50G)
    env.ingress.send(broadcasts(factory, 64))
    await multicast.quiet(limit=40_000)
    drops = await env.apb.read_ok(regs.counter(Event.MCAST))
    if drops:
        fail_if([f"{drops} broadcasts dropped after the reset"], "reset with the side FIFOs deep")
