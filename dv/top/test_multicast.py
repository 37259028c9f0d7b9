"""Random multicast among line-rate unicast, and the ownership invariant at quiet points."""
import random

import cocotb

from ltm_env.egress import FRAME_OVERHEAD_BYTES
from ltm_env.env import LtmEnv
from ltm_env.multicast import Multicast, McastSource, Replica, check_no_ready_low
from ltm_env.params import Mode, NUM_PORTS, cells_of_len, line_rate_bytes_per_cycle, ports_of_mode, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import hold_classes
from ltm_env.traffic import PacketFactory, delayed

UNICAST_LENGTHS = (64, 1500)
MCAST_LENGTHS = (64, 3000)
# Share of each port's line rate offered as unicast
UNICAST_LOAD = 0.9


def unicast_rate(mode, lengths, load):
    """Cells per cycle of one port at a share of its line rate, lengths drawn uniformly."""
    low, high = lengths
    mean_bytes = (low + high) / 2 + FRAME_OVERHEAD_BYTES
    mean_cells = sum(cells_of_len(length) for length in range(low, high + 1)) / (high - low + 1)
    return load * line_rate_bytes_per_cycle(mode) / mean_bytes * mean_cells


async def run_mixed(dut, mode, seed, traffic_cycles):
    env = LtmEnv(dut, seed=seed, max_cycles=200_000)
    multicast = Multicast(env)
    await env.start_and_init()
    await env.bring_up(mode)
    rng = random.Random(seed)
    ports = ports_of_mode(mode)
    env.egress.set_mode("line")
    env.egress.release_delay = (1, 120)
    model = env.model

    source = McastSource(env, seed=seed)
    rate = unicast_rate(mode, UNICAST_LENGTHS, UNICAST_LOAD) / 2
    for port in range(ports):
        for tc in rng.sample(range(8), 2):
            source.add(port, tc, rate=rate, cap=160, lengths=UNICAST_LENGTHS,
                       src_port=rng.randrange(8), pri=rng.randrange(8))
    # One to eight ports of all eight, so in 4x50G some are outside the mode
    for tc in (1, 6):
        source.add_mask(0, tc, rate=0.02, cap=240, lengths=MCAST_LENGTHS, src_port=rng.randrange(8),
                        pri=rng.randrange(8), fanout=(1, NUM_PORTS))
    source.add_mask((1 << ports) - 1, 4, rate=0.01, cap=240, lengths=(64, 512), src_port=7, pri=2)
    env.ingress.stats.clear()
    env.ingress.source = source
    await env.cycles(traffic_cycles)

    # Held quiet point: every port stops reading, the sources stop
    source.stopped = True
    env.egress.set_mode("hold")
    await multicast.held(limit=40_000)
    held = sum(1 for queue in model.pending for entry in queue if isinstance(entry, Replica))
    env.log.info("held: %d replicas waiting in queues, %d multicast packets not yet freed",
                 held, len(model.mcast))

    # Second phase, then everything drains
    env.egress.set_mode("line")
    source.stopped = False
    await env.cycles(traffic_cycles // 2)
    source.stopped = True
    await multicast.quiet(limit=60_000)
    check_no_ready_low(env, f"random multicast {Mode(mode).name}")
    stats = multicast.stats()
    env.log.info("random multicast %s: %s, %d beats, %d cells emitted", Mode(mode).name, stats,
                 env.ingress.stats.beats, env.egress.emitted)
    if stats.get("replicas_delivered", 0) < 100 or stats.get("freed", 0) < 30:
        raise ScoreboardError(f"too little multicast delivered to count as a run: {stats}")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def random_multicast_8x25g(dut):
    await run_mixed(dut, Mode.M8X25G, seed=401, traffic_cycles=16_000)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def random_multicast_4x50g(dut):
    await run_mixed(dut, Mode.M4X50G, seed=402, traffic_cycles=16_000)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def ownership_with_replicas_spread(dut):
    """Replicas of the same packets left in every place at once: sent and released, held by
    the egress side, popped, and waiting in a paused queue. At each quiet point every cell
    is in exactly one place, a multicast cell counted by its references."""
    env = LtmEnv(dut, seed=403, max_cycles=120_000)
    multicast = Multicast(env)
    await env.start_and_init()
    mode = Mode.M4X50G
    await env.bring_up(mode)
    factory = PacketFactory()
    rng = random.Random(403)
    model = env.model
    env.egress.set_mode("fast", [0])
    env.egress.set_mode("hold", [1])
    env.egress.set_mode("manual", [2])
    hold_classes(env, [3], classes=[5])
    env.egress.release_delay = (1, 8)
    await env.cycles(4)
    env.ingress.stats.clear()

    for round_index in range(3):
        plans = []
        for index in range(24):
            plans += delayed(factory.packet(rng.randint(1, 2000), port_mask=0b1111, tc=5,
                                            src_port=rng.randrange(8), pri=rng.randrange(8)),
                             env.cycle + 60 * index)
            plans += factory.packet(rng.randint(1, 600), port=rng.randrange(4), tc=rng.randrange(8),
                                    src_port=rng.randrange(8), pri=rng.randrange(8))
        env.ingress.send(plans)
        await env.wait_until(env.ingress.idle, 5_000, "packets sent")
        env.egress.drain_one(2, 5)
        await multicast.held()
        spread = {queue_of(port, 5): len(model.pending[queue_of(port, 5)]) for port in range(4)}
        env.log.info("round %d: packets waiting per queue of class 5 %s, egress holds %d cells",
                     round_index, spread, env.egress.holding())

    env.egress.set_mode("fast")
    hold_classes(env, [3], on=False, classes=[5])
    await multicast.quiet()
    check_no_ready_low(env, "replicas spread")
