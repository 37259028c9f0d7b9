"""Random unicast traffic over both lanes and both halves with backpressure on every side."""
import random

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.params import MAX_PKT_BYTES, MAX_PKT_CELLS, MODE_4X100G, MODE_8X50G, mode_name, ports_of_mode
from ltm_env.partition import reset_ingress_pool
from ltm_env.traffic import PacketFactory
from ltm_env.two_lane import bring_up, quiet

ROUNDS = 4
PACKETS_PER_ROUND = 1_500


def random_packets(rng, ports, count, factory):
    for _ in range(count):
        pick = rng.random()
        if pick < 0.5:
            length = rng.randint(1, 256)
        elif pick < 0.9:
            length = rng.randint(257, 2048)
        else:
            length = rng.randint(2049, MAX_PKT_BYTES)
        yield factory.packet(length, port=rng.randrange(ports), tc=rng.randrange(8),
                             src_port=rng.randrange(8), pri=rng.randrange(8),
                             ect=rng.getrandbits(1), discard=int(rng.random() < 0.02))


def gated(env, source):
    """Holds packets back while the ingress pool is within two jumbo packets of full, where
    the model's release timing cannot follow the block."""
    limit = reset_ingress_pool(env.num_cells, env.lanes) - 2 * MAX_PKT_CELLS
    occ = env.model.occ
    for plans in source:
        while occ.ingress_used() + len(plans) > limit:
            yield []
        yield plans


def backpressure(env, rng):
    """New drain modes and gaps for every port and lane."""
    ports = ports_of_mode(env.model.config.mode)
    for port in range(ports):
        choice = rng.random()
        if choice < 0.3:
            env.egress.set_mode("line", [port], stall_prob=0.0)
        elif choice < 0.7:
            env.egress.set_mode("rate", [port], rate=rng.uniform(0.2, 0.9), stall_prob=0.005,
                                stall_cycles=(10, 150))
        else:
            env.egress.set_mode("fast", [port], stall_prob=0.01, stall_cycles=(5, 60))
    env.egress.release_delay = (1, rng.randint(4, 40))
    env.egress.release_lanes = rng.choice(("spread", "random", 0, 1))
    if isinstance(env.egress.release_lanes, int):
        # One lane alone takes one release per cycle, so returns wait longer
        env.egress.release_delay = (1, 8)
    env.ingress.lane_gap_prob = [rng.uniform(0.0, 0.3) for _ in range(2)]
    env.ingress.alloc_ready_prob = rng.uniform(0.6, 1.0)
    env.ingress.max_hold = rng.randint(4, 32)


async def run_random(dut, mode, seed):
    env = LtmEnv(dut, seed=seed, max_cycles=600_000)
    admission = await bring_up(env, mode)
    rng = random.Random(seed)
    factory = PacketFactory()
    for round_index in range(ROUNDS):
        backpressure(env, rng)
        env.ingress.source = gated(env, random_packets(rng, ports_of_mode(mode), PACKETS_PER_ROUND, factory))
        await env.cycles(rng.randint(2_000, 6_000))
        env.egress.set_mode("fast", stall_prob=0.0)
        env.ingress.lane_gap_prob = [0.0, 0.0]
        env.ingress.alloc_ready_prob = 1.0
        env.egress.release_lanes = "spread"
        await quiet(env, admission, limit=100_000)
        stats = env.ingress.lane_stats
        env.log.info("random %s round %d: %d and %d beats on the lanes, %d and %d cells on the halves, "
                     "%d and %d releases on the release lanes", mode_name(mode, 2), round_index,
                     stats[0].beats, stats[1].beats, *env.egress.half_emitted, *env.egress.lane_releases)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def random_4x100g(dut):
    await run_random(dut, MODE_4X100G, seed=151)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def random_8x50g(dut):
    await run_random(dut, MODE_8X50G, seed=152)
