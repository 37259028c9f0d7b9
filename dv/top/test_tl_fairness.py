"""Delivered bytes under overload on the two-lane build, one loaded port in each half, against the
guarantee plus the weighted share of the excess over 50 rounds."""
import random

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.params import MIN_QUANTUM, Mode, queue_of
from ltm_env.sched_model import (PortScheduler, QueueBytes, QueueSetup, SchedSettings, dwrr_round_bytes,
                                 expected_bytes, run_overloaded, share_errors)
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource

SHARE_TOLERANCE = 0.02
ROUNDS = 50
WARMUP_CYCLES = 4_000
CAP_CELLS = 160
LENGTHS = (64, 9216)
# A two-lane port has 2 / PORTS slots per cycle, and every flow alone offers that much, so
# each loaded port sees twice its rate and none of its queues runs dry
OFFERED_SLOTS = 2

# Breakout codes keep their values: 1 is 4x100G and 2 is 8x50G in the two-lane build. Each
# half runs the one-lane calendar of two 100G or four 50G ports over its own ports, so the
# reference scheduler of a port is the one-lane one at the port's index within its half.
MODE_4X100G = Mode(1)
MODE_8X50G = Mode(2)
HALF_MODE = {MODE_4X100G: Mode.M2X100G, MODE_8X50G: Mode.M4X50G}
PORTS = {MODE_4X100G: 4, MODE_8X50G: 8}

# Per mode and loaded port (one in each half): class -> (weight, GUAR_BYTES)
SETUPS = {
    MODE_4X100G: {0: {1: (1, 18_432), 4: (2, 0)}, 1: {2: (3, 9_216), 6: (1, 0)}},
    MODE_8X50G: {2: {2: (2, 9_216), 5: (1, 0)}, 5: {0: (1, 9_216), 6: (2, 0)}},
}


def local_port(port):
    return port >> 1


def reference(mode, port, setup, seed, cycles=20_000, start=2_000):
    scheduler = PortScheduler(HALF_MODE[mode], local_port(port),
                              {tc: QueueSetup(weight=weight, guar_bytes=guar) for tc, (weight, guar) in setup.items()})
    return run_overloaded(scheduler, {tc: LENGTHS for tc in setup}, cycles, random.Random(seed), start=start)


def period_of(mode, port, setup, seed):
    """One guarantee period is one DWRR round at the rate the reference predicts."""
    weights = {tc: weight for tc, (weight, _) in setup.items()}
    round_bytes = sum(guar for _, guar in setup.values()) + dwrr_round_bytes(weights, MIN_QUANTUM)
    rate = sum(reference(mode, port, setup, seed)) / 20_000
    return -(-round_bytes // int(rate))


async def run_share(dut, mode, seed):
    setups = SETUPS[mode]
    # Both ports take the longer period, so the window holds exactly ROUNDS periods of each
    period = max(period_of(mode, port, setup, seed + port) for port, setup in setups.items())
    window = ROUNDS * period

    env = LtmEnv(dut, seed=seed, max_cycles=WARMUP_CYCLES + window + 60_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    for port, setup in setups.items():
        for tc, (weight, guar) in setup.items():
            await env.set_weight(queue_of(port, tc), weight)
            await settings.guarantee(queue_of(port, tc), guar)
        await settings.period(port, period)
    await settings.commit()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)

    # Sources on both lanes: the flows of each port come from an even and an odd ingress port
    source = PacedSource(env, seed=seed)
    flows = {}
    for port, setup in setups.items():
        for index, tc in enumerate(setup):
            flows[(port, tc)] = source.add(port, tc, rate=OFFERED_SLOTS / PORTS[mode], cap=CAP_CELLS, lengths=LENGTHS,
                                           src_port=(2 * tc + index) % 8, pri=tc)
    env.ingress.source = source
    await env.cycles(WARMUP_CYCLES)

    before = counted.snapshot()
    lowest = {key: CAP_CELLS for key in flows}
    start = env.cycle
    while env.cycle < start + window:
        await env.cycles(min(100, start + window - env.cycle))
        for key, flow in flows.items():
            lowest[key] = min(lowest[key], source.occupancy(flow.queue))
    delivered = counted.since(before)
    source.stopped = True

    problems = []
    for port, setup in setups.items():
        weights = {tc: weight for tc, (weight, _) in setup.items()}
        guarantees = {tc: guar for tc, (_, guar) in setup.items()}
        seen = {tc: delivered[queue_of(port, tc)] for tc in setup}
        expected = expected_bytes(sum(seen.values()), guarantees, weights, ROUNDS)
        errors = share_errors(seen, expected)
        figures = "; ".join(f"queue {queue_of(port, tc)} (weight {weights[tc]}, GUAR_BYTES {guarantees[tc]}) "
                            f"{seen[tc]} bytes, expected {expected[tc]:.0f}, error {errors[tc]:.4f}" for tc in setup)
        env.log.info("%s port %d (half %d) over %d cycles, %d periods of %d: %s", mode.name, port, port % 2,
                     window, ROUNDS, period, figures)
        if max(errors.values()) > SHARE_TOLERANCE:
            problems.append(f"port {port}: off by more than {SHARE_TOLERANCE:.0%}: {figures}")
    await env.quiet(limit=60_000, queues="all", groups="all")
    empty = {key: value for key, value in lowest.items() if value == 0}
    if empty:
        problems.append(f"queues ran empty during the window, so they were not overloaded: {empty}")
    if problems:
        raise ScoreboardError("shares:\n  " + "\n  ".join(problems))


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def shares_4x100g(dut):
    await run_share(dut, MODE_4X100G, seed=801)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def shares_8x50g(dut):
    await run_share(dut, MODE_8X50G, seed=802)
