"""Received pause stops a class within the frame in progress and one more frame, or within
the commit limit in cells for frames smaller than it (DR-12)."""
import random
from collections import defaultdict

import cocotb

from ltm_env.env import LtmEnv
from ltm_env.hooks import EmitLog
from ltm_env.params import MAX_PKT_CELLS, Mode, cells_of_len, ports_of_mode, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.traffic import PacketFactory

PAUSED_TC = 3
OTHER_TC = 6
# A pick is made only while fewer cells than this are committed to the port
COMMIT_LIMIT = {Mode.M2X100G: 4, Mode.M4X50G: 3, Mode.M8X25G: 2}
# Frames of a paused class that may start after the pause whatever their size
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


class PortCells:
    """Cycle of every emitted cell per port, and the cells of each packet start."""

    def __init__(self, env):
        self.cells = defaultdict(list)
        self.starts = defaultdict(list)
        self.frames = defaultdict(list)
        scoreboard = env.scoreboard
        on_emit = scoreboard.on_emit

        def logged(cycle, port, cell, sop, eop, length, tc, ce, tag):
            result = on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)
            self.cells[port].append(cycle)
            if sop:
                self.starts[port * 8 + tc].append((cycle, cells_of_len(length)))
                self.frames[port].append((cycle, tc, cells_of_len(length)))
            return result

        scoreboard.on_emit = logged

    def late_frames(self, queue, after):
        """(start cycle, cells) of the frames of a queue that started after a cycle."""
        return [(start, cells) for start, cells in self.starts[queue] if start > after]

    def between(self, port, first, last):
        """Cells the port emitted after cycle first and before cycle last."""
        return sum(1 for cycle in self.cells[port] if first < cycle < last)

    def frames_after(self, port, cycle):
        """(start cycle, class, cells) of the port's frames that started after a cycle."""
        return [frame for frame in self.frames[port] if frame[0] > cycle]


def check_trial(limit, late):
    """The frames of the paused class that start after the pause may be one frame of any
    size, or frames of at most the commit limit in cells."""
    cells = sum(size for _, size in late)
    if len(late) > FRAMES_AFTER_PAUSE and cells > limit:
        return [f"{len(late)} frames of {cells} cells started after the pause, expected one frame "
                f"or at most {limit} cells"]
    return []


async def pause_trials(env, emits, pauses, port_cells, rng, port, limit, trials, hold):
    queue = queue_of(port, PAUSED_TC)
    other = queue_of(port, OTHER_TC)
    results = []
    problems = []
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
        late = port_cells.late_frames(queue, rise)
        others = emits.starts_after(other, rise)
        results.append([int(start - rise) for start, _ in late])
        problems += [f"trial {len(results)}: {problem}" for problem in check_trial(limit, late)]
        if not others:
            raise ScoreboardError(f"port {port} sent nothing of class {OTHER_TC} while class "
                                  f"{PAUSED_TC} was paused")

        env.link.pause(port, PAUSED_TC, False, env.cycle)
        resumed = len(emits.starts[queue])
        await env.wait_until(lambda: len(emits.starts[queue]) > resumed, hold,
                             f"queue {queue} sending again after the pause ended")
    return results, problems


async def run_pause(dut, mode, seed):
    env = LtmEnv(dut, seed=seed, max_cycles=150_000)
    emits = EmitLog(env)
    port_cells = PortCells(env)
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
    limit = COMMIT_LIMIT[Mode(mode)]
    summary = []
    failed = []
    for frame, lengths, cap, hold in (("jumbo", (9216, 9216), 4 * MAX_PKT_CELLS, 3 * jumbo_cycles + 400),
                                      ("64-byte", (64, 64), 32, 600)):
        paused.lengths = lengths
        paused.cap = cap
        await env.cycles(1_000)
        results, problems = await pause_trials(env, emits, pauses, port_cells, rng, port, limit,
                                               TRIALS, hold)
        summary.append(f"{frame} frames started {results} cycles after rx_pause was sampled")
        failed += [f"{frame} {problem}" for problem in problems]

    source.stopped = True
    await env.quiet(queues="all", groups="all")
    env.log.info("pause on port %d class %d in %s, commit limit %d cells, %d trials each: %s", port,
                 PAUSED_TC, Mode(mode).name, limit, TRIALS, "; ".join(summary))
    if failed:
        raise ScoreboardError(f"{Mode(mode).name}: " + "; ".join(failed) + f" ({'; '.join(summary)})")


# Window tests: frame length held by each class of the port
MIXED_FRAMES = {1: 9216, 2: 1500, 4: 64, 5: 700, 6: 9216, 7: 64}
JUMBO_FRAMES = {1: 9216, 2: 9216}
WINDOW_BACKLOG = 3
WINDOW_REPEATS = 3
# A port that sent nothing for this long has nothing committed
IDLE_CYCLES = 64


def window_problems(frames, limit, opened, closed, sent_in_window, uniform):
    """Problems of the frames that left after one pause window."""
    problems = []
    for index, (start, tc, cells) in enumerate(frames):
        # Every earlier frame was picked before this one and was still to send, less the
        # cells that left before the window closed
        committed = sum(earlier for _, _, earlier in frames[:index]) - sent_in_window
        if committed >= limit:
            problems.append(f"frame {index + 1} (class {tc}, {cells} cells, first cell "
                            f"{int(start - closed)} cycles after the window) was picked with "
                            f"{committed} cells of earlier frames still to send, expected fewer than "
                            f"{limit}")
    # As in the trials, a frame counts as after the pause from the second cycle on
    late = [(start, cells) for start, _, cells in frames if start > closed + 1]
    in_progress = sum(cells for start, _, cells in frames if start <= closed + 1) > sent_in_window
    cells = sum(size for _, size in late)
    allowed = FRAMES_AFTER_PAUSE + int(in_progress)
    if uniform and len(late) > allowed and cells > limit:
        problems.append(f"{len(late)} frames of {cells} cells started after the pause, expected "
                        f"{'the frame in progress and ' if in_progress else ''}one frame or at most "
                        f"{limit} cells")
    if problems:
        shape = [(int(start - closed), tc, cells) for start, tc, cells in frames]
        problems = [f"window of {closed - opened} cycles from cycle {opened}: {problem}; frames "
                    f"(first cell after the window, class, cells) {shape}" for problem in problems]
    return problems


async def pause_windows(dut, mode, seed, classes, factors):
    """Every class of an idle port is paused, released for a window of a few cycles and
    paused again. Every frame that leaves was picked inside the window, and every frame
    ahead of it that had not left by the window's end was still committed at its pick,
    which the limit bounds. A window of two or more slots of the port lets a frame out.
    """
    env = LtmEnv(dut, seed=seed, max_cycles=150_000)
    port_cells = PortCells(env)
    pauses = PauseLog(env)
    await env.start_and_init()
    await env.bring_up(mode)
    rng = random.Random(seed)
    ports = ports_of_mode(mode)
    port = rng.randrange(ports)
    limit = COMMIT_LIMIT[Mode(mode)]
    uniform = len(set(classes.values())) == 1
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    env.link.response_delay = 0
    factory = PacketFactory()
    for tc in range(8):
        env.link.pause(port, tc, True, env.cycle)
    await env.cycles(8)

    windows = [factor * ports + extra for factor, extra in factors] * WINDOW_REPEATS
    rng.shuffle(windows)
    settle = (limit + 2 * MAX_PKT_CELLS + 8) * ports + 64
    summary = []
    problems = []
    for window in windows:
        # Refill each class, then wait for the port to be idle
        for tc, length in classes.items():
            for _ in range(WINDOW_BACKLOG - env.model.unpopped(queue_of(port, tc))):
                env.ingress.send(factory.packet(length, port=port, tc=tc, src_port=tc, pri=tc))
        await env.wait_until(env.ingress.idle, 2_000, "window frames sent")
        await env.wait_until(lambda: env.model.in_progress[port] is None
                             and env.cycle - max(port_cells.cells[port], default=0) > IDLE_CYCLES,
                             2_000, f"port {port} idle before a window")

        seen = len(pauses.changes)
        start = env.cycle + 2
        for tc in range(8):
            env.link.pause(port, tc, False, start)
        for tc in range(8):
            env.link.pause(port, tc, True, start + window)
        await env.wait_until(lambda: len(pauses.changes) >= seen + 2, window + 8, "pause window driven")
        opened, closed = pauses.changes[seen][0], pauses.changes[seen + 1][0]
        if closed - opened != window:
            raise ScoreboardError(f"pause window of {closed - opened} cycles, planned {window}")
        await env.cycles(settle)

        frames = port_cells.frames_after(port, opened)
        summary.append(f"{window}: " + " ".join(f"{cells}" for _, _, cells in frames))
        sent_in_window = port_cells.between(port, opened, closed + 1)
        problems += window_problems(frames, limit, opened, closed, sent_in_window, uniform)
        if window >= 2 * ports and not frames:
            problems.append(f"window of {window} cycles from cycle {opened} let no frame out")

    for tc in range(8):
        env.link.pause(port, tc, False, env.cycle)
    await env.quiet(queues="all", groups="all")
    env.log.info("pause windows on port %d in %s, commit limit %d, classes %s, cells of each frame "
                 "sent per window length: %s", port, Mode(mode).name, limit, sorted(classes),
                 "; ".join(summary))
    if problems:
        raise ScoreboardError(f"{Mode(mode).name}, {len(problems)} problems:\n  "
                              + "\n  ".join(problems))


# Window lengths as (slots of the port, extra cycles)
MIXED_WINDOWS = [(1, 0), (1, 1), (2, 0), (3, 0), (8, 0)]
JUMBO_WINDOWS = [(1, 0), (2, 0), (3, 0)]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_windows_2x100g(dut):
    await pause_windows(dut, Mode.M2X100G, 94, MIXED_FRAMES, MIXED_WINDOWS)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_windows_4x50g(dut):
    await pause_windows(dut, Mode.M4X50G, 95, MIXED_FRAMES, MIXED_WINDOWS)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_windows_8x25g(dut):
    await pause_windows(dut, Mode.M8X25G, 96, MIXED_FRAMES, MIXED_WINDOWS)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_window_jumbo_pair_2x100g(dut):
    await pause_windows(dut, Mode.M2X100G, 97, JUMBO_FRAMES, JUMBO_WINDOWS)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_window_jumbo_pair_4x50g(dut):
    await pause_windows(dut, Mode.M4X50G, 98, JUMBO_FRAMES, JUMBO_WINDOWS)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_window_jumbo_pair_8x25g(dut):
    await pause_windows(dut, Mode.M8X25G, 99, JUMBO_FRAMES, JUMBO_WINDOWS)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_2x100g(dut):
    await run_pause(dut, Mode.M2X100G, seed=91)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_4x50g(dut):
    await run_pause(dut, Mode.M4X50G, seed=92)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_8x25g(dut):
    await run_pause(dut, Mode.M8X25G, seed=93)
