"""Two enqueues and two dequeues per cycle with single-cell packets, in both modes."""
import random

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.params import MODE_4X100G, MODE_8X50G, mode_name, ports_of_mode
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory
from ltm_env.two_lane import bring_up, lane_figures, quiet

WARMUP_CYCLES = 1_000
WINDOW_CYCLES = 20_000
CREDIT_DEPTH = 32


def single_cells(ports, seed):
    """Packets alternate between the lanes, and each cycle's pair goes to both halves, so
    every port of a half gets exactly its share."""
    rng = random.Random(seed)
    factory = PacketFactory()
    half_ports = ports // 2
    index = 0
    while True:
        rank = (index // 2) % half_ports
        half = (index + index // (2 * half_ports)) % 2
        lane = index % 2
        yield factory.packet(rng.randint(1, 256), port=2 * rank + half, tc=rng.randrange(8),
                             src_port=2 * rng.randrange(4) + lane, pri=rng.randrange(8))
        index += 1


async def run_throughput(dut, mode, seed):
    env = LtmEnv(dut, seed=seed, max_cycles=90_000)
    admission = await bring_up(env, mode, credit_depth=CREDIT_DEPTH)
    env.scoreboard.keep_logs = False
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 8)
    ingress = env.ingress
    ingress.max_hold = 8
    ingress.source = single_cells(ports_of_mode(mode), seed)

    await env.cycles(WARMUP_CYCLES)
    ingress.clear_stats()
    halves_before = list(env.egress.half_emitted)
    await env.cycles(WINDOW_CYCLES)
    lanes = [(stats.beats, stats.cycles, stats.ready_low, stats.alloc_idle) for stats in ingress.lane_stats]
    halves = [after - before for after, before in zip(env.egress.half_emitted, halves_before)]
    lines = lane_figures(env, mode)
    ingress.source = None

    for line in lines:
        env.log.info("throughput %s", line)
    for half, cells in enumerate(halves):
        env.log.info("throughput %s half %d: %d cells in %d cycles (%.4f per cycle)", mode_name(mode, 2),
                     half, cells, WINDOW_CYCLES, cells / WINDOW_CYCLES)
    await quiet(env, admission)

    problems = []
    for lane, (beats, cycles, ready_low, _) in enumerate(lanes):
        if beats != cycles or ready_low:
            problems.append(f"lane {lane}: {beats} beats in {cycles} cycles, enq_ready low in {ready_low}")
    for half, cells in enumerate(halves):
        if cells != WINDOW_CYCLES:
            problems.append(f"half {half}: {cells} cells in {WINDOW_CYCLES} cycles")
    if problems:
        raise ScoreboardError(f"throughput {mode_name(mode, 2)}, expected one beat per lane and one cell "
                              f"per half every cycle with enq_ready high: " + "; ".join(problems))


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def throughput_4x100g(dut):
    await run_throughput(dut, MODE_4X100G, seed=121)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def throughput_8x50g(dut):
    await run_throughput(dut, MODE_8X50G, seed=122)
