"""Counterexamples of the cell ownership model, as directed tests of the block."""
import random
from collections import deque

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks
from ltm_env.maintenance import free_queue, start_flush, wait_flush_done
from ltm_env.params import Event, Mode, queue_of
from ltm_env.pins import read
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory


class PoolWatch:
    """alloc_valid seen low after init_done means the pool had no pointer to offer, which
    sets POOL_EXHAUSTED."""

    def __init__(self, env, hooks):
        self.env = env
        self.empty_cycles = 0
        hooks.samplers.append(self.sample)

    def sample(self, cycle):
        if self.env.init_done and not read(self.env.dut.alloc_valid):
            if not self.empty_cycles:
                self.env.model.set_status("POOL_EXHAUSTED")
            self.empty_cycles += 1
        return False


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def failures_while_walker_busy(dut):
    """Packet A is admitted, the first beat of B fails it, and the first beat of C fails B
    before the maintenance walker has taken A's chain, because a flush of 100 jumbo
    packets keeps the walker busy. Every cell must come back."""
    env = LtmEnv(dut, seed=111, max_cycles=120_000)
    await env.start_and_init()
    await env.bring_up(Mode.M2X100G)
    env.scoreboard.keep_logs = True
    env.egress.set_mode("fast")
    rng = random.Random(111)
    factory = PacketFactory()

    # A paused queue of jumbo packets to flush, none of them scheduled
    flushed = queue_of(1, 4)
    env.link.pause(1, 4, True, env.cycle)
    await env.cycles(8)
    for _ in range(100):
        env.ingress.send(factory.packet(9216, port=1, tc=4, src_port=6, pri=6))
    await env.wait_until(env.ingress.idle, 10_000, "jumbo packets sent")
    await env.cycles(64)
    free_queue(env.model, flushed)
    await start_flush(env, flushed)

    # Back-to-back first beats, each failing the packet before it
    ready_low = env.ingress.stats.ready_low
    plans = []
    for _ in range(150):
        shape = rng.random()
        length = rng.randint(257, 9216)
        packet = factory.packet(length, port=0, tc=rng.randrange(8), src_port=3, pri=1)
        if shape < 0.6:
            plans += packet[:1]
        elif shape < 0.8:
            plans += packet[:rng.randint(1, len(packet) - 1)]
        else:
            plans += factory.packet(length, port=0, tc=rng.randrange(8), src_port=3, pri=1,
                                    eop_at=rng.randrange(len(packet) - 1))
    plans += factory.packet(64, port=0, tc=0, src_port=3, pri=1)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 20_000, "failing packets sent")
    failures = sum(1 for entry in env.scoreboard.beat_log
                   for event in entry[3] if event in (Event.SOP_INSIDE, Event.CELL_COUNT))
    env.log.info("%d admitted packets failed back to back during the flush, enq_ready low in %d "
                 "cycles", failures, env.ingress.stats.ready_low - ready_low)

    await wait_flush_done(env, flushed, 20_000)
    env.link.pause(1, 4, False, env.cycle)
    await env.quiet(queues="all", groups="all")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def cells_returned_at_once_with_pool_empty(dut):
    """Every cell comes back in the cycle after its emission while the pool has almost no
    free pointer, so a returned cell is handed out and linked again at once. A walker that
    read the next link after the release would follow a rewritten link."""
    env = LtmEnv(dut, seed=112, max_cycles=120_000)
    hooks = CycleHooks(env)
    pool = PoolWatch(env, hooks)
    await env.start_and_init()
    await env.bring_up(Mode.M2X100G)
    rng = random.Random(112)
    factory = PacketFactory()

    # Park all but a few pointers on the ingress side, out of the agent's reach
    ingress = env.ingress
    ingress.max_hold = env.num_cells - 6
    await env.wait_until(lambda: len(ingress.held) >= ingress.max_hold, env.num_cells + 512,
                         "pointers taken")
    parked = list(ingress.held)
    ingress.held = deque()
    ingress.max_hold = 2

    # Two- and three-cell packets on both ports, each cell returned the cycle after it left
    env.egress.set_mode("fast")
    env.egress.release_delay = (0, 0)

    def packets():
        while True:
            yield factory.packet(rng.randint(257, 768), port=rng.randrange(2), tc=rng.randrange(8),
                                 src_port=rng.randrange(8), pri=rng.randrange(8))

    ingress.source = packets()
    await env.cycles(6_000)
    ingress.source = None
    sent = ingress.stats.beats
    await env.quiet(queues="all", groups="all")
    env.log.info("%d cells in circulation, %d beats, %d cells emitted, alloc_valid low in %d cycles",
                 env.num_cells - len(parked), sent, env.egress.emitted, pool.empty_cycles)
    if env.egress.emitted < 1_000:
        raise ScoreboardError(f"only {env.egress.emitted} cells emitted with the pool nearly empty")
    ingress.held.extend(parked)
