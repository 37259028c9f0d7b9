"""One enqueue and one dequeue per cycle with single-cell packets, in every breakout mode."""
import random

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.params import Mode, ports_of_mode
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory

WARMUP_CYCLES = 1_000
WINDOW_CYCLES = 20_000
CREDIT_DEPTH = 32


def single_cells(ports, seed):
    """Round robin over the active ports, so every port gets exactly its share."""
    rng = random.Random(seed)
    factory = PacketFactory()
    index = 0
    while True:
        yield factory.packet(rng.randint(1, 256), port=index % ports, tc=rng.randrange(8),
                             src_port=rng.randrange(8), pri=rng.randrange(8))
        index += 1


async def run_throughput(dut, mode, seed):
    env = LtmEnv(dut, seed=seed, max_cycles=80_000)
    await env.start_and_init()
    ports = ports_of_mode(mode)
    await env.bring_up(mode, credit_depth=CREDIT_DEPTH)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 8)
    ingress = env.ingress
    ingress.max_hold = 8
    ingress.source = single_cells(ports, seed)

    await env.cycles(WARMUP_CYCLES)
    ingress.stats.clear()
    emitted_before = env.egress.emitted
    await env.cycles(WINDOW_CYCLES)
    stats = ingress.stats
    cycles = stats.cycles
    beats = stats.beats
    emitted = env.egress.emitted - emitted_before
    ready_low = stats.ready_low
    alloc_idle = stats.alloc_idle
    ingress.source = None

    env.log.info("throughput %s over %d cycles: %.4f enqueue beats per cycle, %.4f cells emitted per "
                 "cycle, enq_ready low in %d cycles, alloc_valid low in %d cycles while ready",
                 Mode(mode).name, cycles, beats / cycles, emitted / cycles, ready_low, alloc_idle)
    await env.quiet(queues="all", groups="all")

    if beats != cycles or emitted != cycles or ready_low:
        raise ScoreboardError(f"throughput {Mode(mode).name}: {beats} beats and {emitted} cells in "
                              f"{cycles} cycles, enq_ready low in {ready_low} cycles; expected one "
                              f"beat and one cell every cycle and enq_ready always high")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def throughput_2x100g(dut):
    await run_throughput(dut, Mode.M2X100G, seed=21)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def throughput_4x50g(dut):
    await run_throughput(dut, Mode.M4X50G, seed=22)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def throughput_8x25g(dut):
    await run_throughput(dut, Mode.M8X25G, seed=23)
