"""7:1 incast into one lossless class in 8x25G, with link partners that honour PFC frames
after the delay of their cable, against the headroom of that delay."""
import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.model import LOSSLESS_DROP
from ltm_env.params import MAX_PKT_BYTES, Event, Mode, group_of, queue_of
from ltm_env.pfc import (LineSource, PfcMonitor, headroom_cells, own_frame_cycles, port_bytes_per_cycle,
                         quantum_cycles, round_trip_cycles)
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import bring_up, hold_classes

MODE = Mode.M8X25G
SOURCES = range(7)
PRI = 3
TARGET_PORT, TARGET_TC = 0, 3
BACKGROUND_PORT = 7
# Shared pools after the partition with 10 km of headroom and the in-flight term
POOL_CELLS = 2700
# Lossy background in bytes per cycle, spread over the held ports
BACKGROUND_RATE = 100.0
# Shortest run of a case and its limit, in cycles
MIN_RUN = 4_000
RUN_LIMIT = 150_000
HEADROOM_POLL = 256

# Target class held until the partners stop
UNTIL_PAUSED = -1

# (name, cable in metres, metres whose headroom is programmed, cycles the target class is
# held at the start, PFC_QUANTA, PFC_REFRESH). A short hold lets the queue build so that
# XOFF lasts until the partners react, which keeps the long cables to one episode. Holding
# the target until the partners stop is the case the headroom is sized for, no drain.
CASES = [
    ("1 m", 1, 1, 0, 1_000, 2_000),
    ("100 m", 100, 100, 0, 1_000, 2_000),
    ("1 km", 1_000, 1_000, 2_000, 0xFFFF, 65_536),
    ("10 km", 10_000, 10_000, 2_000, 0xFFFF, 65_536),
    ("1 km, target held", 1_000, 1_000, UNTIL_PAUSED, 0xFFFF, 65_536),
    ("1 km with 100 m headroom", 1_000, 100, UNTIL_PAUSED, 0xFFFF, 65_536),
]


class LosslessCount:
    """Lossless packets seen leaving the target queue."""

    def __init__(self, env):
        self.emitted = 0
        scoreboard = env.scoreboard
        on_emit = scoreboard.on_emit
        target = queue_of(TARGET_PORT, TARGET_TC)

        def counted(cycle, port, cell, sop, eop, length, tc, ce, tag):
            result = on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)
            if eop and port * 8 + tc == target:
                self.emitted += 1
            return result

        scoreboard.on_emit = counted


async def poll_headroom(env, groups, peaks, running):
    while running["on"]:
        for group in groups:
            value = await env.apb.read_ok(regs.group_stats(group)[2])
            peaks[group] = max(peaks[group], value)
        await env.cycles(HEADROOM_POLL)


async def run_case(env, admission, monitor, counter, name, metres, programmed, hold, quanta, refresh):
    # The partner also waits behind our maximum frame, the worst case the headroom covers
    delay = round_trip_cycles(metres) + own_frame_cycles(MODE)
    headroom = headroom_cells(round_trip_cycles(programmed), MAX_PKT_BYTES, MODE)
    groups = [group_of(src_port, PRI) for src_port in SOURCES]
    settings = []
    for group in groups:
        settings.append((regs.g_headroom(group), headroom))
    for src_port in SOURCES:
        settings += [(regs.pfc_quanta(src_port), quanta), (regs.pfc_refresh(src_port), refresh)]
    await admission.apply(settings)
    # Every case starts with all groups in XON, so the frames of the last case are void
    if monitor.xoff:
        raise ScoreboardError(f"{name}: pfc_xoff 0x{monitor.xoff:016x} at the start")
    env.link.restart_frames()
    env.link.follow_frames(delay, quantum_cycles(MODE))
    held = hold == UNTIL_PAUSED
    if hold:
        hold_classes(env, [TARGET_PORT], classes=[TARGET_TC])
    model = env.model
    drops_before = model.events[LOSSLESS_DROP]
    counted_before = await admission.counter(regs.CNT_LOSSLESS_DROP)
    model.peak_headroom = [0] * len(model.peak_headroom)
    emitted_before = counter.emitted
    pulses_before = len(monitor.pulses)

    source = LineSource(env, seed=500 + metres)
    flows = [source.add(src_port, PRI, TARGET_PORT, TARGET_TC, port_bytes_per_cycle(MODE),
                        (MAX_PKT_BYTES, MAX_PKT_BYTES)) for src_port in SOURCES]
    env.ingress.source = source
    start = env.cycle
    peaks = {group: 0 for group in groups}
    running = {"on": True}
    poller = cocotb.start_soon(poll_headroom(env, groups, peaks, running))
    # Each group goes to XOFF and back on its own, so a case ends once the partner of every
    # group has been paused and the group has returned to XON after that
    state = {"xoff": 0, "episodes": 0, "paused": 0, "ended": 0, "held": bool(hold)}
    all_groups = sum(1 << group for group in groups)

    def finished():
        if state["held"] and not held and env.cycle - start >= hold:
            hold_classes(env, [TARGET_PORT], on=False, classes=[TARGET_TC])
            state["held"] = False
        xoff = monitor.xoff & all_groups
        rose = xoff & ~state["xoff"]
        fell = state["xoff"] & ~xoff
        state["episodes"] += bin(rose).count("1")
        state["xoff"] = xoff
        for src_port, group in zip(SOURCES, groups):
            if not env.link.may_start(src_port, PRI, env.cycle):
                state["paused"] |= 1 << group
        state["ended"] |= fell & state["paused"]
        if not held:
            return state["ended"] == all_groups and env.cycle - start >= MIN_RUN
        return state["paused"] == all_groups and env.cycle - start > delay + 2_000

    await env.wait_until(finished, RUN_LIMIT, f"{name}: every group through an XOFF episode")
    source.stopped = True
    running["on"] = False
    await poller
    if state["held"]:
        hold_classes(env, [TARGET_PORT], on=False, classes=[TARGET_TC])
    target = queue_of(TARGET_PORT, TARGET_TC)

    def drained():
        waiting = model.pending[target]
        return (env.ingress.idle() and model.in_progress[TARGET_PORT] is None and env.egress.idle()
                and all(packet.pending_drop is not None for packet in waiting)
                and (not waiting or env.cycle - env.egress.last_emit_cycle > 256))

    await env.wait_until(drained, 120_000, f"{name}: target queue drained")
    admission.drop_unresolved()
    await admission.quiet(drain=False, queues="all", groups="all", limit=120_000)

    counted = await admission.counter(regs.CNT_LOSSLESS_DROP) - counted_before
    sent = sum(flow.sent_packets for flow in flows)
    figures = dict(case=name, delay=delay, headroom=headroom, peak_read=max(peaks.values()),
                   peak_model=max(model.peak_headroom[group] for group in groups), drops=counted,
                   model_drops=model.events[LOSSLESS_DROP] - drops_before, sent=sent,
                   emitted=counter.emitted - emitted_before, episodes=state["episodes"],
                   frames=len(monitor.pulses) - pulses_before, cycles=env.cycle - start)
    env.log.info("incast %(case)s: delay %(delay)d cycles, headroom %(headroom)d cells per group, peak "
                 "headroom use %(peak_read)d read (%(peak_model)d in the model), lossless drops %(drops)d, "
                 "%(sent)d lossless packets sent and %(emitted)d out, %(episodes)d XOFF episodes, %(frames)d "
                 "PFC frames, %(cycles)d cycles", figures)
    return figures


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def incast_7_to_1(dut):
    """Every cable delay with its headroom: no lossless drop, every lossless packet out.
    Headroom below the delay: lossless drops are seen.

    The partners react after the cable both ways, a MAC response of 1 us and the wire time
    of one maximum frame of ours, and G_HEADROOM is the specification's H for the cable and
    the MAC response with 9,216-byte frames. The target port drains one cell per slot."""
    env = LtmEnv(dut, seed=501, max_cycles=1_200_000)
    admission = await bring_up(env, MODE, hold=[])
    monitor = PfcMonitor(env)
    counter = LosslessCount(env)
    background_ports = list(range(1, 8))
    hold_classes(env, background_ports, classes=[0])

    settings = [(regs.EGRESS_POOL, POOL_CELLS), (regs.INGRESS_POOL, POOL_CELLS)]
    for src_port in SOURCES:
        group = group_of(src_port, PRI)
        settings += [(regs.lossless(src_port), 1 << PRI), (regs.g_alpha(group), 5), (regs.g_xon_hyst(group), 0)]
    await admission.apply(settings)
    for group in (group_of(src_port, PRI) for src_port in SOURCES):
        env.model.lenient[group] = 8

    # Lossy background fills both shared pools and stays there
    background = LineSource(env, seed=502)
    for port in background_ports:
        background.add(BACKGROUND_PORT, 0, port, 0, BACKGROUND_RATE / len(background_ports),
                       (MAX_PKT_BYTES, MAX_PKT_BYTES), limit=POOL_CELLS // 36 // len(background_ports) + 2,
                       honour_pause=False)
    env.ingress.source = background
    await admission.quiet(drain=False, queues="all", groups="all", limit=40_000)
    env.log.info("background holds %d shared cells of %d, %d lossy frames dropped",
                 env.model.occ.ingress_used(), POOL_CELLS, env.model.events[Event.THRESHOLD])

    results = []
    for case in CASES:
        results.append(await run_case(env, admission, monitor, counter, *case))

    hold_classes(env, background_ports, on=False, classes=[0])
    await admission.quiet(queues="all", groups="all", limit=60_000)

    problems = []
    for figures, case in zip(results, CASES):
        expect_drops = case[2] < case[1]
        if expect_drops and not figures["drops"]:
            problems.append(f"{figures['case']}: no lossless drop with headroom below the delay")
        if not expect_drops and (figures["drops"] or figures["model_drops"] or figures["emitted"] != figures["sent"]):
            problems.append(f"{figures['case']}: {figures['drops']} lossless drops counted, {figures['sent']} sent "
                            f"and {figures['emitted']} out")
        if not figures["episodes"]:
            problems.append(f"{figures['case']}: no XOFF episode")
    env.log.info("%-26s %8s %9s %10s %6s %8s", "case", "delay", "headroom", "peak use", "drops", "episodes")
    for figures in results:
        env.log.info("%-26s %8d %9d %10d %6d %8d", figures["case"], figures["delay"], figures["headroom"],
                     figures["peak_read"], figures["drops"], figures["episodes"])
    if problems or monitor.problems:
        raise ScoreboardError("incast:\n  " + "\n  ".join(problems + monitor.problems))
