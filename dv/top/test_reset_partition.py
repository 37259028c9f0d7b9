"""The buffer filled from reset with no pool or threshold setting written."""
import heapq
import random

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.params import MAX_PKT_BYTES, MAX_PKT_CELLS, NUM_PRIS, NUM_QUEUES, Event, Mode
from ltm_env.pins import read
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import Admission, hold_classes
from ltm_env.traffic import PacketFactory

# In-flight term of the reset partition (interface, Buffer partition): addresses held by
# the ingress side, undecided beats and dropped cells, and twelve failed jumbo packets
INGRESS_HELD = 32
UNDECIDED_AND_DROPPED = 9
FAILED_CELLS = 12 * MAX_PKT_CELLS
RESET_IN_FLIGHT = INGRESS_HELD + UNDECIDED_AND_DROPPED + FAILED_CELLS

RANDOM_PACKETS = 40
SMALL_PACKETS = 200
FAILED_PACKETS = 40
FILL_LIMIT = 80_000
HELD_RELEASE = 1 << 40


def reset_ingress_pool(num_cells):
    return num_cells - RESET_IN_FLIGHT


class AllocWatch:
    """Cycles after init_done in which alloc_valid was low, whether or not the ingress side
    asked."""

    def __init__(self, env):
        self.env = env
        self.low_cycles = []
        sample = env.ingress.sample

        def sampling(cycle):
            if env.init_done and cycle > env.init_cycle and not read(env.dut.alloc_valid):
                self.low_cycles.append(cycle)
            sample(cycle)

        env.ingress.sample = sampling

    def check(self, problems):
        if self.low_cycles:
            problems.append(f"alloc_valid low in {len(self.low_cycles)} cycles after init_done, first at "
                            f"{self.low_cycles[0]}, with reset settings")


class FillTo:
    """Packets of every group and class over the enabled ports while they fit under a target
    of the ingress pool's use, as the model counts it before each packet."""

    def __init__(self, env, rng, factory, target, lengths, ports=2):
        self.env = env
        self.rng = rng
        self.factory = factory
        self.target = target
        self.lengths = lengths
        self.ports = ports

    def __iter__(self):
        return self

    def __next__(self):
        left = self.target - self.env.model.occ.ingress_used()
        if left <= 0:
            raise StopIteration
        length = min(self.rng.randint(*self.lengths), left * 256)
        rng = self.rng
        return self.factory.packet(length, port=rng.randrange(self.ports), tc=rng.randrange(8),
                                   src_port=rng.randrange(8), pri=rng.randrange(NUM_PRIS))


def traffic(factory, rng, count, lengths, ports=2):
    """Unicast packets of every priority group and class over the enabled ports."""
    plans = []
    for _ in range(count):
        plans += factory.packet(rng.randint(*lengths), port=rng.randrange(ports), tc=rng.randrange(8),
                                src_port=rng.randrange(8), pri=rng.randrange(NUM_PRIS))
    return plans


async def start_from_reset(dut, seed):
    """Reset, init and the port enables of 2x100G, nothing else written."""
    env = LtmEnv(dut, seed=seed, max_cycles=200_000)
    watch = AllocWatch(env)

    # The agent's store and the beat it offers
    env.ingress.max_hold = INGRESS_HELD - 1
    await env.start_and_init()
    pool = reset_ingress_pool(env.num_cells)
    seen = await env.apb.read_ok(regs.INGRESS_POOL)
    if seen != pool:
        raise ScoreboardError(f"INGRESS_POOL reads {seen} after reset, expected {pool}")
    if env.model.config.ingress_pool != pool:
        raise ScoreboardError(f"the model resets INGRESS_POOL to {env.model.config.ingress_pool}, the interface to "
                              f"{pool}")
    await env.bring_up(Mode.M2X100G)
    admission = Admission(env)
    return env, watch, admission, pool


def fail_if(problems):
    if problems:
        raise ScoreboardError("\n  ".join(problems))


async def filled(env, queues_paused, limit=FILL_LIMIT):
    """Enqueue over and every cell of the running port read by the egress side."""
    model = env.model
    await env.wait_until(lambda: env.ingress.idle() and not model.open and all(
        not model.pending[queue] for queue in range(NUM_QUEUES) if queue not in queues_paused)
        and all(packet is None for packet in model.in_progress), limit, "enqueue over, running port read")
    await env.cycles(64)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def fill_from_reset(dut):
    """2x100G from reset with nothing but the port enables written. Port 0 has every class
    paused, and the egress side reads every cell of port 1 and keeps all of its returns.
    Lossy traffic of every group fills the pool to one jumbo packet below its reset size,
    then jumbo packets that fail at their last beat follow back to back, each admitted with
    its 36 cells left for the maintenance walker (the term F of the partition), and more
    traffic fills the pool to the last cell. alloc_valid never falls, admission drops what
    does not fit, and every cell comes back once the port resumes and the egress side
    returns its addresses."""
    env, watch, admission, pool = await start_from_reset(dut, 541)
    model = env.model
    rng = random.Random(541)
    factory = PacketFactory()
    paused = list(range(8))
    hold_classes(env, [0])
    env.egress.set_mode("fast")
    env.egress.release_delay = (HELD_RELEASE, HELD_RELEASE)
    await env.cycles(4)

    env.ingress.source = FillTo(env, rng, factory, pool - MAX_PKT_CELLS, (64, MAX_PKT_BYTES))
    await filled(env, paused)
    problems = []
    if model.occ.ingress_used() != pool - MAX_PKT_CELLS:
        problems.append(f"setup: {model.occ.ingress_used()} pool cells used, expected {pool - MAX_PKT_CELLS}")
    watch.check(problems)
    fail_if(problems)

    # Failing jumbo packets, every one admitted
    env.ingress.stats.clear()
    plans = []
    for _ in range(FAILED_PACKETS):
        plans += factory.packet(MAX_PKT_BYTES, port=rng.randrange(2), tc=rng.randrange(8), src_port=rng.randrange(8),
                                pri=rng.randrange(NUM_PRIS), eop_at=MAX_PKT_CELLS)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, FILL_LIMIT, "failing packets sent")
    env.log.info("%d failing jumbo packets in %d cycles, enq_ready low in %d of them", FAILED_PACKETS,
                 env.ingress.stats.cycles, env.ingress.stats.ready_low)
    if model.events[Event.CELL_COUNT] != FAILED_PACKETS or model.events[Event.THRESHOLD]:
        problems.append(f"setup: {model.events[Event.CELL_COUNT]} cell count errors and "
                        f"{model.events[Event.THRESHOLD]} threshold drops, expected every failing packet admitted")

    # The pool to its last cell, and beyond
    env.ingress.send(traffic(factory, rng, RANDOM_PACKETS, (64, MAX_PKT_BYTES)))
    env.ingress.send(traffic(factory, rng, SMALL_PACKETS, (64, 256)))
    await filled(env, paused)
    free = await env.apb.read_ok(regs.FREE_CELLS)
    held = len(env.egress.releases)
    env.log.info("filled: ingress pool %d of %d, %d free cells, %d cells at egress, %d held by the ingress side, "
                 "%d threshold drops", model.occ.ingress_used(), pool, free, held, len(env.ingress.held),
                 model.events[Event.THRESHOLD])
    if model.occ.ingress_used() != pool:
        problems.append(f"setup: {model.occ.ingress_used()} of {pool} pool cells used, the traffic did not fill it")
    if not model.events[Event.THRESHOLD]:
        problems.append("setup: no threshold drop")
    await env.scoreboard.check_quiet()
    await admission.check_registers(problems)
    watch.check(problems)
    fail_if(problems)

    # Everything back
    hold_classes(env, [0], on=False)
    env.egress.releases = [(env.cycle,) + entry[1:] for entry in env.egress.releases]
    heapq.heapify(env.egress.releases)
    env.egress.release_delay = (1, 16)
    await admission.quiet(queues="all", groups="all", limit=FILL_LIMIT)
    watch.check(problems)
    fail_if(problems)
