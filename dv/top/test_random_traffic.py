"""Random packet lengths on every active port, with allocation backpressure and credit starvation."""
import random

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.params import MAX_PKT_BYTES, MAX_PKT_CELLS, Mode, NUM_PORTS, ports_of_mode
from ltm_env.partition import in_flight_cells, ingress_pool_left, reset_ingress_pool
from ltm_env.traffic import PacketFactory


def random_length(rng):
    pick = rng.random()
    if pick < 0.4:
        return rng.randint(1, 256)
    if pick < 0.7:
        return rng.randint(257, 2048)
    return rng.randint(2049, MAX_PKT_BYTES)


def random_packets(rng, ports, count):
    factory = PacketFactory()
    for _ in range(count):
        yield factory.packet(random_length(rng), port=rng.randrange(ports), tc=rng.randrange(8),
                             src_port=rng.randrange(8), pri=rng.randrange(8), ect=rng.randrange(2))


class RoomGate:
    """Holds the next packet back while the ingress view has no room for it within the
    buffer partition or the reset ingress pool, whichever is smaller.

    The full build never comes near this limit, so its run is unchanged. On the reduced
    build the backlog would reach the pool edge, where the model cannot follow the block.
    A decision sees a release five cycles after it and the model at once, so a packet that
    just fits the model's free count may be dropped, and past the partition the allocation
    port runs dry. We keep a jumbo packet of margin to stay clear of both.
    """

    def __init__(self, env):
        self.env = env
        partition = ingress_pool_left(env.num_cells, 0, in_flight_cells(env.ingress))
        room = min(reset_ingress_pool(env.num_cells), partition)
        self.limit = room - MAX_PKT_CELLS
        self.held_cycles = 0

    def packets(self, source):
        occ = self.env.model.occ
        for plans in source:
            while occ.ingress_used() + len(plans) > self.limit:
                self.held_cycles += 1
                yield []
            yield plans


def random_egress(env, rng, ports):
    """Each port drains at line rate, as fast as it can or at a random rate, with stalls."""
    for port in range(ports):
        mode = rng.choice(["line", "fast", "rate"])
        env.egress.set_mode(mode, [port], rate=rng.uniform(0.1, 0.6),
                            stall_prob=0.002, stall_cycles=(100, 600))


async def run_random(dut, mode, seed, packets_per_phase):
    env = LtmEnv(dut, seed=seed, max_cycles=150_000)
    await env.start_and_init()
    rng = random.Random(seed)
    ports = ports_of_mode(mode)
    await env.bring_up(mode)
    for port in range(NUM_PORTS):
        await env.set_credit_depth(port, rng.randint(2, 16))
    env.egress.release_delay = (1, 40)
    ingress = env.ingress
    ingress.alloc_ready_prob = 0.7
    ingress.gap_prob = 0.2
    ingress.max_hold = 48
    gate = RoomGate(env)

    # Phase one ends with every port starved of credit and packets left in the queues
    random_egress(env, rng, ports)
    ingress.source = gate.packets(random_packets(rng, ports, packets_per_phase))
    await env.wait_until(ingress.idle, 60_000, "end of phase one")
    env.egress.set_mode("hold")
    await env.quiet(drain=False, queues="all", groups="all")

    # Phase two drains the backlog under new rates, then everything is checked
    random_egress(env, rng, ports)
    ingress.alloc_ready_prob = 0.9
    ingress.source = gate.packets(random_packets(rng, ports, packets_per_phase))
    await env.quiet(drain=True, limit=80_000, queues="all", groups="all")
    if gate.held_cycles:
        env.log.info("packets held back for room in %d cycles, ingress view limit %d cells",
                     gate.held_cycles, gate.limit)
    env.log.info("random traffic %s: %d beats, %d cells emitted", Mode(mode).name,
                 ingress.stats.beats, env.egress.emitted)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def random_lengths_2x100g(dut):
    await run_random(dut, Mode.M2X100G, seed=31, packets_per_phase=250)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def random_lengths_8x25g(dut):
    await run_random(dut, Mode.M8X25G, seed=32, packets_per_phase=400)
