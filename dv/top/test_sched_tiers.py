"""Strict priority over the guaranteed and DWRR tiers, paused strict classes, guarantees ahead
of DWRR, and the tier charging of DR-11."""
import random

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.params import MIN_QUANTUM, Mode, ports_of_mode, queue_of
from ltm_env.sched_model import (PortScheduler, QueueBytes, QueueSetup, SchedSettings, expected_bytes,
                                 port_line_bps, run_overloaded, share_errors)
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource

SHARE_TOLERANCE = 0.02
# Part of the port's slots that must carry a cell while its queues are backlogged
SLOTS_USED = 0.98
SETTLE_CYCLES = 400
GUARANTEE = 6_000
GUAR_PERIOD = 1_000
# About ten DWRR rounds of three quanta, so a queue's share is known to a tenth or so
DEBT_WINDOW = 12_000
DEBT_TOLERANCE = 0.15


class PortWindow:
    """Bytes and packet starts per class of one port, and cells per slot, over a window."""

    def __init__(self, env, counted, port):
        self.env = env
        self.counted = counted
        self.port = port

    async def measure(self, cycles):
        env = self.env
        before = self.counted.snapshot()
        cells = env.egress.ports[self.port].emitted
        start = env.cycle
        await env.cycles(cycles)
        delivered = self.counted.since(before)
        slots = (env.cycle - start) / ports_of_mode(env.model.config.mode)
        self.cells_per_slot = (env.egress.ports[self.port].emitted - cells) / slots
        self.bytes = {tc: delivered[queue_of(self.port, tc)] for tc in range(8)}
        self.starts = {tc: len(self.counted.starts_between(queue_of(self.port, tc), start, env.cycle))
                       for tc in range(8)}
        return self

    def served(self):
        return sorted(tc for tc, count in self.starts.items() if count)


def check_only(problems, phase, window, classes):
    """Only the given classes started packets, and the port used its slots."""
    if window.served() != sorted(classes):
        problems.append(f"{phase}: classes {window.served()} started packets (starts {window.starts}), "
                        f"expected only {sorted(classes)}")
    if window.cells_per_slot < SLOTS_USED:
        problems.append(f"{phase}: {window.cells_per_slot:.4f} cells per slot of the port, expected at "
                        f"least {SLOTS_USED}")


async def drain_class(env, source, flow, limit=20_000):
    flow.enabled = False
    await env.wait_until(lambda: env.model.unpopped(flow.queue) == 0
                         and not (env.model.open is not None and env.model.open.packet is not None
                                  and env.model.open.packet.queue == flow.queue),
                         limit, f"queue {flow.queue} drained")
    await env.cycles(SETTLE_CYCLES)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def strict_tiers_4x50g(dut):
    """Port 1 of 4x50G holds strict classes 6 and 2, a guaranteed class 3 and a DWRR class 1,
    all backlogged. Class 6 alone is served, then class 2 alone once class 6 is drained, then
    the other tiers. A strict class paused by rx_pause blocks nothing, and takes the port back
    when the pause ends."""
    env = LtmEnv(dut, seed=311, max_cycles=120_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    mode = Mode.M4X50G
    port = 1
    await env.start_and_init()
    await env.bring_up(mode)
    await settings.strict(port, (1 << 6) | (1 << 2))
    await settings.guarantee(queue_of(port, 3), GUARANTEE)
    await settings.period(port, GUAR_PERIOD)
    await settings.commit()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)

    source = PacedSource(env, seed=311)
    rate = 1.2 / ports_of_mode(mode)
    flows = {tc: source.add(port, tc, rate=rate, cap=120, lengths=(64, 4000), src_port=tc, pri=tc)
             for tc in (6, 2, 3, 1)}
    # Other ports carry traffic too
    source.add(0, 6, rate=0.1, cap=64, lengths=(64, 1500), src_port=0, pri=0)
    source.add(3, 1, rate=0.1, cap=64, lengths=(64, 1500), src_port=7, pri=1)
    env.ingress.source = source
    window = PortWindow(env, counted, port)
    problems = []
    figures = []

    await env.cycles(2_000)
    check_only(problems, "strict classes 6 and 2 backlogged", await window.measure(3_000), [6])
    figures.append(f"6 and 2 backlogged: starts {window.starts}")

    await drain_class(env, source, flows[6])
    check_only(problems, "strict class 2 backlogged", await window.measure(3_000), [2])
    figures.append(f"2 backlogged: starts {window.starts}")

    await drain_class(env, source, flows[2])
    check_only(problems, "no strict class backlogged", await window.measure(3_000), [1, 3])
    figures.append(f"no strict class: starts {window.starts}")

    # A paused strict class yields to the other tiers
    flows[6].enabled = True
    env.link.pause(port, 6, True, env.cycle)
    await env.wait_until(lambda: env.model.unpopped(flows[6].queue) > 5, 5_000, "class 6 refilled")
    check_only(problems, "strict class 6 paused and backlogged", await window.measure(3_000), [1, 3])
    figures.append(f"6 paused: starts {window.starts}")

    env.link.pause(port, 6, False, env.cycle)
    await env.cycles(SETTLE_CYCLES)
    check_only(problems, "strict class 6 after its pause", await window.measure(3_000), [6])
    figures.append(f"6 resumed: starts {window.starts}")

    # Strict picks charge only the shapers, so class 6 joins DWRR with no debt
    await settings.strict(port, 0)
    await settings.commit()
    await env.cycles(SETTLE_CYCLES)
    shared = await window.measure(DEBT_WINDOW)
    total = sum(shared.bytes[tc] for tc in (1, 3, 6))
    periods = DEBT_WINDOW / GUAR_PERIOD
    expected = expected_bytes(total, {3: GUARANTEE}, {1: 1, 3: 1, 6: 1}, periods)
    errors = share_errors({tc: shared.bytes[tc] for tc in (1, 3, 6)}, expected)
    figures.append(f"no strict class after the commit: bytes {[shared.bytes[tc] for tc in (1, 3, 6)]} of classes "
                   f"1, 3 and 6, errors against guarantee plus equal shares "
                   f"{[round(errors[tc], 4) for tc in (1, 3, 6)]}")
    if max(errors.values()) > DEBT_TOLERANCE:
        problems.append(f"after strict class 6 became DWRR: errors {errors} against guarantee plus equal "
                        f"shares, beyond {DEBT_TOLERANCE}")

    source.stopped = True
    await env.quiet(queues="all", groups="all")
    env.log.info("strict tiers on port %d of %s: %s", port, mode.name, "; ".join(figures))
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def guarantees_ahead_of_dwrr_2x100g(dut):
    """Port 0 of 2x100G: classes 4 and 6 have guarantees and weight 1, class 0 weight 128, all
    backlogged. In every period both guarantees leave at the period's start, ahead of the DWRR
    tier, where weight 1 of 130 would give them almost nothing. Then class 4 stays idle for a
    few periods and comes back: its unused guarantee is not carried over."""
    env = LtmEnv(dut, seed=312, max_cycles=120_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    mode = Mode.M2X100G
    port = 0
    period = 2_000
    guarantees = {4: 40_000, 6: 20_000}
    periods = 7
    idle_periods = 3
    lengths = (64, 1500)
    await env.start_and_init()
    await env.bring_up(mode)
    await env.set_weight(queue_of(port, 0), 128)
    for tc, guarantee in guarantees.items():
        await settings.guarantee(queue_of(port, tc), guarantee)
    await settings.period(port, period)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)

    source = PacedSource(env, seed=312)
    rate = 1.2 / ports_of_mode(mode)
    flows = {tc: source.add(port, tc, rate=rate, cap=200, lengths=lengths, src_port=tc, pri=tc)
             for tc in (0, 4, 6)}
    env.ingress.source = source
    await env.cycles(2_000)
    # Periods restart at the commit
    start = await settings.commit()

    # Both guarantees at the model's port rate take this long
    setups = {0: QueueSetup(weight=128)}
    setups.update({tc: QueueSetup(guar_bytes=guarantee) for tc, guarantee in guarantees.items()})
    scheduler = PortScheduler(mode, port, setups, guar_period=period)
    model_bytes = run_overloaded(scheduler, {tc: lengths for tc in setups}, 20_000, random.Random(312), start=2_000)
    port_rate = sum(model_bytes) / 20_000
    lead = int(sum(guarantees.values()) / port_rate) + 64
    # A guaranteed pick may overrun its credit by a few packets, paid back in the next period
    overrun = 3 * lengths[1]

    def started(tc, first, last):
        return sum(length for cycle, length, _ in counted.starts.get(queue_of(port, tc), []) if first <= cycle < last)

    await env.cycles(periods * period + 100)
    problems = []
    early = {tc: [] for tc in guarantees}
    for index in range(1, periods):
        first = start + index * period
        for tc, guarantee in guarantees.items():
            at_start = started(tc, first, first + lead)
            early[tc].append(at_start)
            if at_start < guarantee - overrun:
                problems.append(f"period {index}: class {tc} started {at_start} bytes in the first {lead} cycles, "
                                f"expected its guarantee of {guarantee} ahead of the DWRR tier")

    # Class 4 idle for a few periods, then backlogged again from a period start
    flows[4].enabled = False
    await env.wait_until(lambda: env.model.unpopped(flows[4].queue) == 0, 5_000, "class 4 drained")
    back = start + ((env.cycle - start) // period + idle_periods) * period
    await env.cycles(back - 1_000 - env.cycle)
    env.link.pause(port, 4, True, env.cycle)
    flows[4].enabled = True
    await env.cycles(900)
    env.link.pause(port, 4, False, back - 1)
    await env.cycles(back + period + 100 - env.cycle)
    first_back = started(4, back, back + period)
    most = guarantees[4] + overrun + MIN_QUANTUM + lengths[1]
    if first_back > most:
        problems.append(f"class 4 started {first_back} bytes in its first period after {idle_periods} idle "
                        f"periods, expected at most its guarantee {guarantees[4]} with one quantum and the overrun")
    source.stopped = True
    await env.quiet(queues="all", groups="all")
    env.log.info("guarantees %s bytes per %d cycles beside weight 128 on port %d: bytes started in the first %d "
                 "cycles of each period %s (model port rate %.1f bytes per cycle); class 4 after %d idle periods "
                 "started %d bytes in its first period (at most %d)", guarantees, period, port, lead, early,
                 port_rate, idle_periods, first_back, most)
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def dr11_guarantee_and_equal_weights_8x25g(dut):
    """DR-11: a 25G port, queues A and B overloaded with weights 1:1, A guaranteed 10 of the
    port's 25 Gb/s. Charged by tier, A gets 17.5 and B 7.5 parts of 25, not 12.5 each. The
    egress side drains as fast as the slots allow, so the guarantee is programmed as 40% of
    the port rate the model predicts, and the figures are scaled back to 25 Gb/s."""
    seed = 313
    mode = Mode.M8X25G
    port = 4
    lengths = (64, 1500)
    setup = {2: QueueSetup(weight=1), 5: QueueSetup(weight=1)}
    scheduler = PortScheduler(mode, port, setup)
    model_bytes = run_overloaded(scheduler, {2: lengths, 5: lengths}, 20_000, random.Random(seed), start=2_000)
    port_rate = sum(model_bytes) / 20_000
    share = 10e9 / port_line_bps(mode)

    # One guarantee period per DWRR round of 2 quanta at the excess rate
    period = int(2 * MIN_QUANTUM / ((1 - share) * port_rate))
    guarantee = round(share * port_rate * period)
    periods = 16
    window = periods * period

    env = LtmEnv(dut, seed=seed, max_cycles=window + 60_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    await settings.guarantee(queue_of(port, 2), guarantee)
    await settings.period(port, period)
    await settings.commit()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    source = PacedSource(env, seed=seed)
    flows = {tc: source.add(port, tc, rate=1.2 / ports_of_mode(mode), cap=120, lengths=lengths,
                            src_port=tc, pri=tc) for tc in setup}
    env.ingress.source = source
    await env.cycles(3_000)
    measured = await PortWindow(env, counted, port).measure(window)
    source.stopped = True

    seen = {tc: measured.bytes[tc] for tc in setup}
    total = sum(seen.values())
    expected = expected_bytes(total, {2: guarantee}, {2: 1, 5: 1}, periods)
    errors = share_errors(seen, expected)
    line = port_line_bps(mode) / 1e9
    scaled = {tc: seen[tc] / total * line for tc in setup}
    env.log.info("DR-11 on port %d of %s over %d periods of %d cycles (%d cycles), guarantee %d bytes "
                 "(%.1f%% of the model's %.2f bytes per cycle): A (queue %d) %.2f and B (queue %d) %.2f "
                 "of %.0f Gb/s, expected %.2f and %.2f, errors %.4f and %.4f", port, mode.name, periods,
                 period, window, guarantee, 100 * share, port_rate, flows[2].queue, scaled[2],
                 flows[5].queue, scaled[5], line, expected[2] / total * line, expected[5] / total * line,
                 errors[2], errors[5])
    await env.quiet(queues="all", groups="all")
    if max(errors.values()) > SHARE_TOLERANCE:
        raise ScoreboardError(f"DR-11: A {scaled[2]:.2f} and B {scaled[5]:.2f} of {line:.0f} Gb/s, expected "
                              f"{expected[2] / total * line:.2f} and {expected[5] / total * line:.2f} "
                              f"within {SHARE_TOLERANCE:.0%}")



@cocotb.test(timeout_time=2, timeout_unit="ms")
async def strict_tiers_8x25g(dut):
    """Port 6 of 8x25G holds a strict class 5, a guaranteed class 1 and DWRR classes 0 and
    7, all backlogged. Class 5 alone is served, and the other three share the port once it
    is drained."""
    env = LtmEnv(dut, seed=314, max_cycles=80_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    mode = Mode.M8X25G
    port = 6
    await env.start_and_init()
    await env.bring_up(mode)
    await settings.strict(port, 1 << 5)
    await settings.guarantee(queue_of(port, 1), GUARANTEE // 4)
    await settings.period(port, GUAR_PERIOD)
    await settings.commit()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)

    source = PacedSource(env, seed=314)
    rate = 1.2 / ports_of_mode(mode)
    flows = {tc: source.add(port, tc, rate=rate, cap=120, lengths=(64, 4000), src_port=tc, pri=tc)
             for tc in (5, 1, 0, 7)}
    source.add(2, 3, rate=0.05, cap=64, lengths=(64, 1500), src_port=3, pri=3)
    env.ingress.source = source
    window = PortWindow(env, counted, port)
    problems = []
    figures = []

    await env.cycles(2_000)
    check_only(problems, "strict class 5 backlogged", await window.measure(4_000), [5])
    figures.append(f"5 backlogged: starts {window.starts}")

    await drain_class(env, source, flows[5])
    check_only(problems, "no strict class backlogged", await window.measure(4_000), [0, 1, 7])
    figures.append(f"no strict class: starts {window.starts}")

    source.stopped = True
    await env.quiet(queues="all", groups="all")
    env.log.info("strict tiers on port %d of %s: %s", port, mode.name, "; ".join(figures))
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test()
async def reference_scheduler_alone(dut):
    """The reference scheduler by itself, without the block: strict classes starve the other
    tiers, the highest first, a paused strict class yields, DR-11 splits 70:30, and a shaped
    queue sends BURST + RATE x T / 65536 bytes give or take one packet."""
    mode = Mode.M4X50G
    lengths = {tc: (64, 1500) for tc in (1, 2, 3, 6)}
    problems = []

    def served(scheduler, cycles, start):
        scheduler.pops.clear()
        run_overloaded(scheduler, lengths, cycles, random.Random(1), start=start)
        return sorted({pop.tc for pop in scheduler.pops})

    scheduler = PortScheduler(mode, 1, {3: QueueSetup(guar_bytes=6_000)}, strict=(1 << 6) | (1 << 2),
                              guar_period=1_000)
    if served(scheduler, 5_000, 0) != [6]:
        problems.append(f"strict 6 and 2 backlogged: classes {sorted({pop.tc for pop in scheduler.pops})} picked")
    scheduler.paused = 1 << 6
    if served(scheduler, 5_000, scheduler.cycle) != [2]:
        problems.append("strict 6 paused: class 2 alone expected")
    scheduler.paused = (1 << 6) | (1 << 2)
    if served(scheduler, 5_000, scheduler.cycle) != [1, 3]:
        problems.append("both strict classes paused: classes 1 and 3 expected")

    setup = {2: QueueSetup(weight=1, guar_bytes=10_000), 5: QueueSetup(weight=1)}
    # A period of about one DWRR round of two quanta beside the guarantee
    period = 1_510
    scheduler = PortScheduler(Mode.M8X25G, 4, setup, guar_period=period)
    delivered = run_overloaded(scheduler, {2: (64, 1500), 5: (64, 1500)}, 50 * period, random.Random(2),
                               start=2_000)
    expected = expected_bytes(sum(delivered), {2: 10_000}, {2: 1, 5: 1}, 50)
    errors = share_errors({2: delivered[2], 5: delivered[5]}, expected)
    if max(errors.values()) > SHARE_TOLERANCE:
        problems.append(f"guarantee plus equal weights: errors {errors}")

    rate, burst = 213_333, 18_432
    scheduler = PortScheduler(Mode.M2X100G, 0, {4: QueueSetup(rate=rate, burst=burst)})
    delivered = run_overloaded(scheduler, {4: (1500, 1500)}, 20_000, random.Random(3))
    sent = sum(pop.length for pop in scheduler.pops)
    if abs(sent - (burst + rate * 20_000 / 65536)) > 1500:
        problems.append(f"shaped queue sent {sent} bytes in 20,000 cycles")
    dut._log.info("reference scheduler: %d problems", len(problems))
    if problems:
        raise ScoreboardError("\n  ".join(problems))
