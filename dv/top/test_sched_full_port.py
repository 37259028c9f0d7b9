"""The 2% target with all eight queues of one port overloaded: a shaped strict queue, two
guaranteed queues and five DWRR queues, over 50 rounds."""
import os
import random
from dataclasses import dataclass

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.params import MIN_QUANTUM, NUM_CLASSES, Mode, ports_of_mode, queue_of
from ltm_env.sched_model import (RATE_SHIFT, PortScheduler, QueueBytes, QueueSetup, SchedSettings,
                                 dwrr_round_bytes, expected_bytes, run_overloaded, share_errors)
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource

SHARE_TOLERANCE = 0.02
ROUNDS = 50
WARMUP_CYCLES = 4_000
CAP_CELLS = 160
LENGTHS = (64, 9216)
# Short strict packets, so the strict queue's bucket swings by little more than one refill
STRICT_LENGTHS = (64, 1500)
STRICT_TC = 7
# Part of the port's rate that the strict queue's shaper allows
STRICT_PART = 0.1
RATE_CYCLES = 20_000

GUARANTEED = {2: (1, 9_216), 5: (4, 18_432)}
SMALL_WEIGHTS = {0: 1, 1: 2, 3: 4, 4: 1, 6: 1}
LARGE_WEIGHTS = {0: 1, 1: 2, 3: 8, 4: 32, 6: 128}
SMALL_GUARANTEED = {2: (1, 9_216), 5: (1, 18_432)}
PORT_OF_MODE = {Mode.M2X100G: 0, Mode.M4X50G: 2, Mode.M8X25G: 5}

LONG = os.environ.get("LTM_LONG") == "1"
LONG_REASON = "over 300,000 cycles; run with LTM_LONG=1 make top-test_sched_full_port"


@dataclass
class FullPort:
    mode: Mode
    weights: dict
    guaranteed: dict

    @property
    def port(self):
        return PORT_OF_MODE[self.mode]

    def all_weights(self):
        weights = dict(self.weights)
        weights.update({tc: weight for tc, (weight, _) in self.guaranteed.items()})
        return weights

    def guarantees(self):
        return {tc: self.guaranteed.get(tc, (0, 0))[1] for tc in self.all_weights()}

    def round_bytes(self):
        return sum(self.guarantees().values()) + dwrr_round_bytes(self.all_weights(), MIN_QUANTUM)

    def lengths(self):
        lengths = {tc: LENGTHS for tc in self.all_weights()}
        lengths[STRICT_TC] = STRICT_LENGTHS
        return lengths

    def scheduler(self, strict_rate, period=None):
        queues = {tc: QueueSetup(weight=weight, guar_bytes=self.guarantees()[tc])
                  for tc, weight in self.all_weights().items()}
        queues[STRICT_TC] = QueueSetup(rate=strict_rate)
        extra = {} if period is None else {"guar_period": period}
        return PortScheduler(self.mode, self.port % ports_of_mode(self.mode), queues, strict=1 << STRICT_TC,
                             **extra)


def strict_rate_code(setup, seed):
    """RATE of the strict queue: a part of what the reference scheduler delivers on the port
    with the strict queue unshaped and idle."""
    scheduler = setup.scheduler(0)
    lengths = setup.lengths()
    del lengths[STRICT_TC]
    delivered = run_overloaded(scheduler, lengths, RATE_CYCLES, random.Random(seed), start=2_000)
    return round(STRICT_PART * sum(delivered) / RATE_CYCLES * (1 << RATE_SHIFT))


def model_period(setup, strict_rate, seed):
    """Cycles of one round at the rate the reference scheduler leaves the non-strict queues."""
    scheduler = setup.scheduler(strict_rate)
    delivered = run_overloaded(scheduler, setup.lengths(), RATE_CYCLES, random.Random(seed), start=2_000)
    rest = (sum(delivered) - delivered[STRICT_TC]) / RATE_CYCLES
    return -(-setup.round_bytes() // int(rest)), rest


def expected_of(setup, strict_rate, delivered, cycles):
    """Guarantee plus weighted share of the excess for every non-strict queue, and the shaped
    rate for the strict one."""
    rest = sum(delivered[tc] for tc in setup.all_weights())
    expected = expected_bytes(rest, setup.guarantees(), setup.all_weights(), ROUNDS)
    expected[STRICT_TC] = strict_rate * cycles / (1 << RATE_SHIFT)
    return expected


def model_errors(setup, strict_rate, period, seed):
    """The reference scheduler's own errors over 50 periods, for the printout."""
    scheduler = setup.scheduler(strict_rate, period)
    start = -(-WARMUP_CYCLES // period) * period
    delivered = run_overloaded(scheduler, setup.lengths(), ROUNDS * period, random.Random(seed), start=start)
    return share_errors(delivered, expected_of(setup, strict_rate, delivered, ROUNDS * period))


async def run_full_port(dut, setup, seed):
    mode, port = setup.mode, setup.port
    ports = ports_of_mode(mode)
    strict_rate = strict_rate_code(setup, seed)
    period, rest_rate = model_period(setup, strict_rate, seed)
    window = ROUNDS * period

    env = LtmEnv(dut, seed=seed, max_cycles=WARMUP_CYCLES + 2 * period + window + 60_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    for tc, weight in setup.all_weights().items():
        await env.set_weight(queue_of(port, tc), weight)
        await settings.guarantee(queue_of(port, tc), setup.guarantees()[tc])
    await settings.strict(port, 1 << STRICT_TC)
    await settings.queue_shaper(queue_of(port, STRICT_TC), strict_rate)
    await settings.period(port, period)
    committed = await settings.commit()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)

    source = PacedSource(env, seed=seed)
    lengths = setup.lengths()
    for tc in range(NUM_CLASSES):
        source.add(port, tc, rate=1 / ports, cap=CAP_CELLS, lengths=lengths[tc], src_port=tc, pri=tc)
    env.ingress.source = source

    # The window starts and ends on guarantee period boundaries
    first_period = -(-(WARMUP_CYCLES + env.cycle - committed) // period)
    start = committed + 1 + first_period * period
    await env.cycles(start - env.cycle)
    before = counted.snapshot()
    lowest = [CAP_CELLS] * NUM_CLASSES
    while env.cycle < start + window:
        await env.cycles(min(200, start + window - env.cycle))
        for tc in range(NUM_CLASSES):
            lowest[tc] = min(lowest[tc], source.occupancy(queue_of(port, tc)))
    cycles = env.cycle - start
    delivered = [counted.since(before)[queue_of(port, tc)] for tc in range(NUM_CLASSES)]
    source.stopped = True

    expected = expected_of(setup, strict_rate, delivered, cycles)
    errors = share_errors(delivered, expected)
    reference = model_errors(setup, strict_rate, period, seed)
    weights = setup.all_weights()

    def role(tc):
        if tc == STRICT_TC:
            return f"strict, RATE {strict_rate}"
        if setup.guarantees()[tc]:
            return f"weight {weights[tc]}, GUAR_BYTES {setup.guarantees()[tc]}"
        return f"weight {weights[tc]}"

    figures = "; ".join(f"queue {queue_of(port, tc)} ({role(tc)}) {delivered[tc]} bytes, expected "
                        f"{expected[tc]:.0f}, error {errors[tc]:.4f} (model {reference[tc]:.4f})"
                        for tc in range(NUM_CLASSES))
    total = sum(delivered)
    env.log.info("full port %s port %d over %d cycles: %d periods of %d cycles (rounds of %d bytes), %d bytes "
                 "at %.1f bytes per cycle, %.1f to the non-strict queues (model %.1f): %s; worst error %.4f; "
                 "lowest occupancy %s", mode.name, port, cycles, ROUNDS, period, setup.round_bytes(), total,
                 total / cycles, (total - delivered[STRICT_TC]) / cycles, rest_rate, figures,
                 max(errors.values()), lowest)
    await env.quiet(limit=60_000, queues="all", groups="all")

    if min(lowest) == 0:
        raise ScoreboardError(f"a queue ran empty during the window: lowest occupancy {lowest}")
    wrong = [tc for tc in range(NUM_CLASSES) if errors[tc] > SHARE_TOLERANCE]
    if wrong:
        raise ScoreboardError(f"{mode.name}: classes {wrong} off by more than {SHARE_TOLERANCE:.0%} of their "
                              f"expected bytes: {figures}")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def full_port_small_weights_2x100g(dut):
    await run_full_port(dut, FullPort(Mode.M2X100G, SMALL_WEIGHTS, SMALL_GUARANTEED), seed=341)


@cocotb.skipif(not LONG, reason=LONG_REASON)
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def full_port_small_weights_4x50g(dut):
    await run_full_port(dut, FullPort(Mode.M4X50G, SMALL_WEIGHTS, SMALL_GUARANTEED), seed=342)


@cocotb.skipif(not LONG, reason=LONG_REASON)
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def full_port_small_weights_8x25g(dut):
    await run_full_port(dut, FullPort(Mode.M8X25G, SMALL_WEIGHTS, SMALL_GUARANTEED), seed=343)


@cocotb.skipif(not LONG, reason=LONG_REASON)
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def full_port_weights_to_128_2x100g(dut):
    await run_full_port(dut, FullPort(Mode.M2X100G, LARGE_WEIGHTS, GUARANTEED), seed=344)


@cocotb.skipif(not LONG, reason=LONG_REASON)
@cocotb.test(timeout_time=80, timeout_unit="ms")
async def full_port_weights_to_128_4x50g(dut):
    await run_full_port(dut, FullPort(Mode.M4X50G, LARGE_WEIGHTS, GUARANTEED), seed=345)


@cocotb.skipif(not LONG, reason=LONG_REASON)
@cocotb.test(timeout_time=150, timeout_unit="ms")
async def full_port_weights_to_128_8x25g(dut):
    await run_full_port(dut, FullPort(Mode.M8X25G, LARGE_WEIGHTS, GUARANTEED), seed=346)
