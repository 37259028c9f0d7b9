"""Received pause stops a class within the frame in progress and one more (DR-12)."""
import random

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.hooks import EmitLog
from ltm_env.params import MAX_PKT_CELLS, Mode, ports_of_mode, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource

PAUSED_TC = 3
OTHER_TC = 6
# Frames of a paused class that may start after rx_pause rises: the one more of DR-12
FRAMES_AFTER_PAUSE = 1
TRIALS = 5


class PauseLog:
    """Cycle in which each change of rx_pause is driven. The block samples it at the edge
    that ends that cycle, and a cell leaving at that same edge was already on its way, so
    frames count as after the pause from the next cycle on."""

    def __init__(self, env):
        self.changes = []
        link = env.link
        drive = link.drive
        self.level = link.level

        def logged(cycle):
            drive(cycle)
            if link.level != self.level:
                self.changes.append((cycle, link.level))
                self.level = link.level

        link.drive = logged


async def pause_trials(env, emits, pauses, rng, port, frame, trials, hold):
    queue = queue_of(port, PAUSED_TC)
    other = queue_of(port, OTHER_TC)
    results = []
    for _ in range(trials):
        await env.cycles(rng.randint(100, 600))
        await env.wait_until(lambda: env.model.unpopped(queue) >= 2, 5_000,
                             f"two packets waiting in queue {queue}")
        seen = len(pauses.changes)
        env.link.pause(port, PAUSED_TC, True, env.cycle)
        await env.wait_until(lambda: len(pauses.changes) > seen, env.link.response_delay + 8,
                             "rx_pause driven")
        rise = pauses.changes[seen][0] + 1
        await env.cycles(hold)
        late = emits.starts_after(queue, rise)
        others = emits.starts_after(other, rise)
        results.append([int(start - rise) for start in late])
        if not others:
            raise ScoreboardError(f"port {port} sent nothing of class {OTHER_TC} while class "
                                  f"{PAUSED_TC} was paused")

        env.link.pause(port, PAUSED_TC, False, env.cycle)
        resumed = len(emits.starts[queue])
        await env.wait_until(lambda: len(emits.starts[queue]) > resumed, hold,
                             f"queue {queue} sending again after the pause ended")
    return results


async def run_pause(dut, mode, seed):
    env = LtmEnv(dut, seed=seed, max_cycles=150_000)
    emits = EmitLog(env)
    pauses = PauseLog(env)
    await env.start_and_init()
    await env.bring_up(mode)
    rng = random.Random(seed)
    ports = ports_of_mode(mode)
    port = ports - 1
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    env.link.response_delay = 20

    source = PacedSource(env, seed=seed)
    # Offered above what the port leaves it, so the class always has frames waiting
    paused = source.add(port, PAUSED_TC, rate=1.2 / ports, cap=4 * MAX_PKT_CELLS, lengths=(9216, 9216),
                        src_port=1, pri=PAUSED_TC)
    source.add(port, OTHER_TC, rate=0.2 / ports, cap=64, lengths=(64, 1500), src_port=2, pri=OTHER_TC)
    for other_port in range(ports - 1):
        source.add(other_port, PAUSED_TC, rate=0.3 / ports, cap=64, lengths=(64, 9216),
                   src_port=other_port, pri=PAUSED_TC)
    env.ingress.source = source

    # A jumbo takes 36 slots of the port, a port has a slot every `ports` cycles
    jumbo_cycles = MAX_PKT_CELLS * ports
    summary = []
    failed = []
    for frame, lengths, cap, hold in (("jumbo", (9216, 9216), 4 * MAX_PKT_CELLS, 3 * jumbo_cycles + 400),
                                      ("64-byte", (64, 64), 32, 600)):
        paused.lengths = lengths
        paused.cap = cap
        await env.cycles(1_000)
        results = await pause_trials(env, emits, pauses, rng, port, frame, TRIALS, hold)
        summary.append(f"{frame} frames started {results} cycles after rx_pause was sampled")
        failed += [starts for starts in results if len(starts) > FRAMES_AFTER_PAUSE]

    source.stopped = True
    await env.quiet(queues="all", groups="all")
    env.log.info("pause on port %d class %d in %s, %d trials each: %s", port, PAUSED_TC,
                 Mode(mode).name, TRIALS, "; ".join(summary))
    if failed:
        raise ScoreboardError(f"{Mode(mode).name}: in {len(failed)} trials more than the frame in "
                              f"progress and {FRAMES_AFTER_PAUSE} more left after rx_pause was "
                              f"sampled: {'; '.join(summary)}")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_2x100g(dut):
    await run_pause(dut, Mode.M2X100G, seed=91)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_4x50g(dut):
    await run_pause(dut, Mode.M4X50G, seed=92)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_8x25g(dut):
    await run_pause(dut, Mode.M8X25G, seed=93)
