"""Delivered bytes under overload against the guarantee plus the weighted share of the excess,
over 50 rounds."""
import os
import random

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.params import MIN_QUANTUM, Mode, ports_of_mode, queue_of
from ltm_env.sched_model import (PortScheduler, QueueBytes, QueueSetup, SchedSettings,
                                 dwrr_round_bytes, expected_bytes, run_overloaded, share_errors)
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource

SHARE_TOLERANCE = 0.02
ROUNDS = 50
WARMUP_CYCLES = 4_000
CAP_CELLS = 160
LENGTHS = (64, 9216)

# Per mode: loaded port and (class: weight, GUAR_BYTES); a class with GUAR_BYTES 0 is DWRR only
SETUPS = {
    Mode.M2X100G: (0, {1: (1, 18_432), 4: (2, 0)}),
    Mode.M4X50G: (2, {2: (2, 9_216), 5: (1, 0)}),
    Mode.M8X25G: (5, {0: (1, 9_216), 6: (2, 0)}),
}

LONG = os.environ.get("LTM_LONG") == "1"
LONG_WEIGHTS = {1: 128, 2: 64}
LONG_OFFERED = 0.75
LONG_CAP_CELLS = 400


def model_rate(mode, port, setup, seed):
    """Bytes per cycle the reference scheduler delivers on the port under overload."""
    scheduler = PortScheduler(mode, port % ports_of_mode(mode),
                              {tc: QueueSetup(weight=weight, guar_bytes=guar)
                               for tc, (weight, guar) in setup.items()})
    cycles = 20_000
    delivered = run_overloaded(scheduler, {tc: LENGTHS for tc in setup}, cycles, random.Random(seed),
                               start=2_000)
    return sum(delivered) / cycles


def model_window(mode, port, setup, period, seed):
    """The reference scheduler's own errors over the same window, for the printout."""
    scheduler = PortScheduler(mode, port % ports_of_mode(mode),
                              {tc: QueueSetup(weight=weight, guar_bytes=guar)
                               for tc, (weight, guar) in setup.items()}, guar_period=period)
    delivered = run_overloaded(scheduler, {tc: LENGTHS for tc in setup}, ROUNDS * period,
                               random.Random(seed), start=WARMUP_CYCLES)
    total = sum(delivered)
    expected = expected_bytes(total, {tc: guar for tc, (_, guar) in setup.items()},
                              {tc: weight for tc, (weight, _) in setup.items()}, ROUNDS)
    return share_errors({tc: delivered[tc] for tc in setup}, expected)


async def run_share(dut, mode, seed):
    port, setup = SETUPS[mode]
    ports = ports_of_mode(mode)
    weights = {tc: weight for tc, (weight, _) in setup.items()}
    guarantees = {tc: guar for tc, (_, guar) in setup.items()}

    # One guarantee period is one DWRR round at the rate the model predicts for the port
    round_bytes = sum(guarantees.values()) + dwrr_round_bytes(weights, MIN_QUANTUM)
    rate = model_rate(mode, port, setup, seed)
    period = -(-round_bytes // int(rate))
    window = ROUNDS * period

    env = LtmEnv(dut, seed=seed, max_cycles=WARMUP_CYCLES + window + 40_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    for tc, weight in weights.items():
        await env.set_weight(queue_of(port, tc), weight)
        await settings.guarantee(queue_of(port, tc), guarantees[tc])
    await settings.period(port, period)
    await settings.commit()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)

    source = PacedSource(env, seed=seed)
    flows = [source.add(port, tc, rate=1 / ports, cap=CAP_CELLS, lengths=LENGTHS, src_port=tc, pri=tc)
             for tc in setup]
    env.ingress.source = source
    await env.cycles(WARMUP_CYCLES)

    queues = {flow.tc: flow.queue for flow in flows}
    before = counted.snapshot()
    lowest = {tc: CAP_CELLS for tc in setup}
    start = env.cycle
    while env.cycle < start + window:
        await env.cycles(min(100, start + window - env.cycle))
        for tc, queue in queues.items():
            lowest[tc] = min(lowest[tc], source.occupancy(queue))
    delivered = counted.since(before)
    source.stopped = True

    seen = {tc: delivered[queue] for tc, queue in queues.items()}
    total = sum(seen.values())
    expected = expected_bytes(total, guarantees, weights, ROUNDS)
    errors = share_errors(seen, expected)
    model_errors = model_window(mode, port, setup, period, seed)
    dwrr_rounds = (total - ROUNDS * sum(guarantees.values())) / dwrr_round_bytes(weights, MIN_QUANTUM)
    figures = "; ".join(
        f"queue {queues[tc]} (weight {weights[tc]}, GUAR_BYTES {guarantees[tc]}) {seen[tc]} bytes, "
        f"expected {expected[tc]:.0f}, error {errors[tc]:.4f} (model {model_errors[tc]:.4f})"
        for tc in setup)
    env.log.info("shares %s port %d over %d cycles: %d guarantee periods of %d cycles, %.1f DWRR rounds "
                 "of %d bytes, %d bytes at %.1f bytes per cycle (model %.1f): %s; lowest occupancy %s",
                 mode.name, port, window, ROUNDS, period, dwrr_rounds,
                 dwrr_round_bytes(weights, MIN_QUANTUM), total, total / window, rate, figures, lowest)
    await env.quiet(limit=60_000, queues="all", groups="all")

    if min(lowest.values()) == 0:
        raise ScoreboardError(f"a queue ran empty during the window: lowest occupancy {lowest}")
    if max(errors.values()) > SHARE_TOLERANCE:
        raise ScoreboardError(f"{mode.name}: delivered bytes off by more than {SHARE_TOLERANCE:.0%} "
                              f"of guarantee plus weighted share: {figures}")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def shares_2x100g(dut):
    await run_share(dut, Mode.M2X100G, seed=301)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def shares_4x50g(dut):
    await run_share(dut, Mode.M4X50G, seed=302)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def shares_8x25g(dut):
    await run_share(dut, Mode.M8X25G, seed=303)


@cocotb.skipif(not LONG, reason="about 1.4 million cycles; run with LTM_LONG=1 make top-test_sched_share")
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def shares_128_to_64_fifty_rounds(dut):
    """Skipped unless LTM_LONG=1, because it takes about 1.4 million cycles; run it with
    LTM_LONG=1 make top-test_sched_share. The second review's case over 50 full rounds at the
    minimum quantum: weights 128 and 64 on two queues of one 2x100G port, each offered 75% of
    the port's cells and held near 400 cells."""
    seed = 304
    mode = Mode.M2X100G
    port = 0
    round_bytes = dwrr_round_bytes(LONG_WEIGHTS, MIN_QUANTUM)
    goal = ROUNDS * round_bytes
    env = LtmEnv(dut, seed=seed, max_cycles=2_500_000)
    counted = QueueBytes(env)
    await env.start_and_init()
    await env.bring_up(mode)
    for tc, weight in LONG_WEIGHTS.items():
        await env.set_weight(queue_of(port, tc), weight)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)

    source = PacedSource(env, seed=seed)
    flows = [source.add(port, tc, rate=LONG_OFFERED / ports_of_mode(mode), cap=LONG_CAP_CELLS,
                        lengths=(64, 9216), src_port=tc, pri=tc) for tc in LONG_WEIGHTS]
    env.ingress.source = source
    await env.cycles(WARMUP_CYCLES)

    queues = {flow.tc: flow.queue for flow in flows}
    before = counted.snapshot()
    lowest = {tc: LONG_CAP_CELLS for tc in LONG_WEIGHTS}
    start = env.cycle
    while sum(counted.since(before)[queue] for queue in queues.values()) < goal:
        await env.cycles(200)
        for tc, queue in queues.items():
            lowest[tc] = min(lowest[tc], source.occupancy(queue))
    delivered = counted.since(before)
    cycles = env.cycle - start
    source.stopped = True

    seen = {tc: delivered[queue] for tc, queue in queues.items()}
    total = sum(seen.values())
    expected = expected_bytes(total, {}, LONG_WEIGHTS, ROUNDS)
    errors = share_errors(seen, expected)
    figures = "; ".join(f"queue {queues[tc]} (weight {LONG_WEIGHTS[tc]}) {seen[tc] / total:.4f} of "
                        f"{total} bytes (error {errors[tc]:.4f})" for tc in LONG_WEIGHTS)
    env.log.info("shares 128 to 64 over %.2f rounds of %d bytes, %d cycles: %s; lowest occupancy %s",
                 total / round_bytes, round_bytes, cycles, figures, lowest)
    await env.quiet(limit=60_000, queues="all", groups="all")
    if min(lowest.values()) == 0:
        raise ScoreboardError(f"a queue ran empty during the window: lowest occupancy {lowest}")
    if max(errors.values()) > SHARE_TOLERANCE:
        raise ScoreboardError(f"shares off by more than {SHARE_TOLERANCE:.0%} over 50 rounds: {figures}")
