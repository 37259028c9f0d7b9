"""7:1 incast into one lossless class in 8x50G on the two-lane build, at every cable whose headroom fits."""
import math
import os

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.model import LOSSLESS_DROP
from ltm_env.params import MAX_PKT_BYTES, MAX_PKT_CELLS, Event, Mode, cells_of_len, group_of, queue_of
from ltm_env.pfc import (CLOCK_HZ, MAC_RESPONSE_NS, PFC_RAISE_CYCLES, WIRE_OVERHEAD_BYTES, LineSource,
                         PfcMonitor, round_trip_cycles)
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import bring_up, hold_classes

# Breakout codes keep their values, and code 2 is 8x50G in the two-lane build
MODE_8X50G = Mode(2)
PORT_GBPS = 50
PORT_BYTES_PER_CYCLE = PORT_GBPS * 1e9 / 8 / CLOCK_HZ

# Seven sources on both lanes (ports 1 to 7) into class 3 of port 0
SOURCES = range(1, 8)
PRI = 3
TARGET_PORT, TARGET_TC = 0, 3
BACKGROUND_SRC = 0
BACKGROUND_RATE = 100.0
FRAME = MAX_PKT_BYTES

# In-flight term of the partition for this stream: one packet under reception per ingress
# port, the uncounted cells of both lanes and an ingress side that holds up to 32 addresses
UNCOUNTED_PER_LANE = 9
LANES = 2
HELD_ADDRESSES = 32
IN_FLIGHT = 8 * MAX_PKT_CELLS + LANES * UNCOUNTED_PER_LANE + HELD_ADDRESSES

MIN_RUN = 4_000
RUN_LIMIT = 200_000
HEADROOM_POLL = 256
# Cables beyond 1 km are tried at every kilometre up to 10 km. CI runs the longest that fits,
# and the kilometres between it and 1 km run with LTM_LONG=1.
LONG_CABLES = range(2_000, 10_001, 1_000)
LONG = os.environ.get("LTM_LONG") == "1"


def headroom_cells(delay):
    """H of the specification for one group at 50 Gb/s and frames of FRAME bytes."""
    wire = PORT_BYTES_PER_CYCLE * (PFC_RAISE_CYCLES + delay) + MAX_PKT_BYTES + WIRE_OVERHEAD_BYTES
    return math.ceil(wire / (FRAME + WIRE_OVERHEAD_BYTES)) * cells_of_len(FRAME) + MAX_PKT_CELLS


def own_frame_cycles():
    return math.ceil((MAX_PKT_BYTES + WIRE_OVERHEAD_BYTES) / PORT_BYTES_PER_CYCLE)


def incast_cells(metres):
    return len(SOURCES) * headroom_cells(round_trip_cycles(metres))


def cases(num_cells):
    """1 m, 100 m and 1 km always, then every longer kilometre whose headroom and a shared pool
    of one maximum frame per port fit beside the in-flight term."""
    room = num_cells - IN_FLIGHT - 8 * MAX_PKT_CELLS
    chosen = [1, 100, 1_000] + [metres for metres in LONG_CABLES if incast_cells(metres) <= room]
    return chosen, room


class LosslessCount:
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


async def run_case(env, admission, monitor, counter, metres):
    name = f"{metres:,} m"
    delay = round_trip_cycles(metres) + own_frame_cycles()
    headroom = headroom_cells(round_trip_cycles(metres))
    groups = [group_of(src_port, PRI) for src_port in SOURCES]
    await admission.apply([(regs.g_headroom(group), headroom) for group in groups])
    if monitor.xoff:
        raise ScoreboardError(f"{name}: pfc_xoff 0x{monitor.xoff:016x} at the start")
    env.link.restart_frames()
    env.link.follow_frames(delay, 512 / (PORT_GBPS * 1e9) * CLOCK_HZ)
    hold_classes(env, [TARGET_PORT], classes=[TARGET_TC])
    model = env.model
    drops_before = model.events[LOSSLESS_DROP]
    counted_before = await admission.counter(regs.CNT_LOSSLESS_DROP)
    emitted_before = counter.emitted

    source = LineSource(env, seed=700 + metres)
    flows = [source.add(src_port, PRI, TARGET_PORT, TARGET_TC, PORT_BYTES_PER_CYCLE, (FRAME, FRAME))
             for src_port in SOURCES]
    env.ingress.source = source
    start = env.cycle
    peaks = {group: 0 for group in groups}
    running = {"on": True}
    poller = cocotb.start_soon(poll_headroom(env, groups, peaks, running))
    all_groups = sum(1 << group for group in groups)
    state = {"paused": 0, "episodes": 0, "xoff": 0}

    # The target is held until every partner has stopped, the case the headroom is sized for
    def paused_everywhere():
        xoff = monitor.xoff & all_groups
        state["episodes"] += bin(xoff & ~state["xoff"]).count("1")
        state["xoff"] = xoff
        for src_port, group in zip(SOURCES, groups):
            if not env.link.may_start(src_port, PRI, env.cycle):
                state["paused"] |= 1 << group
        return state["paused"] == all_groups and env.cycle - start > max(MIN_RUN, delay + 2_000)

    await env.wait_until(paused_everywhere, RUN_LIMIT, f"{name}: every partner paused")
    source.stopped = True
    running["on"] = False
    await poller
    hold_classes(env, [TARGET_PORT], on=False, classes=[TARGET_TC])
    target = queue_of(TARGET_PORT, TARGET_TC)
    await env.wait_until(lambda: env.ingress.idle() and env.egress.idle()
                         and model.in_progress[TARGET_PORT] is None and not model.pending[target],
                         200_000, f"{name}: target queue drained")
    await admission.quiet(drain=False, queues="all", groups="all", limit=120_000)

    return dict(case=name, delay=delay, headroom=headroom, peak=max(peaks.values()),
                drops=await admission.counter(regs.CNT_LOSSLESS_DROP) - counted_before,
                model_drops=model.events[LOSSLESS_DROP] - drops_before,
                sent=sum(flow.sent_packets for flow in flows), emitted=counter.emitted - emitted_before,
                episodes=state["episodes"], cycles=env.cycle - start)


async def incast(dut, every_km):
    """No lossless drop and every lossless packet out, at each cable whose programmed headroom
    fits the buffer. The partners react after the cable both ways, a MAC response of 1 us and
    one maximum frame of ours."""
    env = LtmEnv(dut, seed=711, max_cycles=4_000_000)
    admission = await bring_up(env, MODE_8X50G, hold=[])
    monitor = PfcMonitor(env)
    counter = LosslessCount(env)
    chosen, room = cases(env.num_cells)
    if not every_km:
        chosen = [metres for metres in chosen if metres <= 1_000] + [metres for metres in chosen[-1:] if metres > 1_000]
    longest = max(incast_cells(metres) for metres in chosen)
    pool = env.num_cells - longest - IN_FLIGHT
    env.log.info("cables %s m, %d cells of headroom at the longest, shared pools of %d cells (MAC response %d ns)",
                 chosen, longest, pool, MAC_RESPONSE_NS)
    if longest > room:
        raise ScoreboardError(f"the headroom of 1 km ({incast_cells(1_000)} cells) does not fit {room} cells, so the "
                              f"partition of this test is wrong for the build")

    background_ports = list(range(1, 8))
    hold_classes(env, background_ports, classes=[0])
    settings = [(regs.EGRESS_POOL, pool), (regs.INGRESS_POOL, pool)]
    for src_port in SOURCES:
        group = group_of(src_port, PRI)
        settings += [(regs.lossless(src_port), 1 << PRI), (regs.g_alpha(group), 5), (regs.g_xon_hyst(group), 0),
                     (regs.pfc_quanta(src_port), 0xFFFF), (regs.pfc_refresh(src_port), 65_536)]
    await admission.apply(settings)

    # Lossy background from an even and an odd source keeps the shared pools full on both lanes
    background = LineSource(env, seed=712)
    for index, port in enumerate(background_ports):
        background.add(BACKGROUND_SRC + (index % 2), 0, port, 0, BACKGROUND_RATE / len(background_ports),
                       (MAX_PKT_BYTES, MAX_PKT_BYTES), limit=pool // 36 // len(background_ports) + 2,
                       honour_pause=False)
    env.ingress.source = background
    await admission.quiet(drain=False, queues="all", groups="all", limit=60_000)
    env.log.info("background holds %d shared cells of %d, %d lossy frames dropped",
                 env.model.occ.ingress_used(), pool, env.model.events[Event.THRESHOLD])

    results = [await run_case(env, admission, monitor, counter, metres) for metres in chosen]
    hold_classes(env, background_ports, on=False, classes=[0])
    await admission.quiet(queues="all", groups="all", limit=100_000)

    problems = []
    for figures in results:
        if figures["drops"] or figures["model_drops"] or figures["emitted"] != figures["sent"]:
            problems.append(f"{figures['case']}: {figures['drops']} lossless drops counted "
                            f"({figures['model_drops']} in the model), {figures['sent']} sent and "
                            f"{figures['emitted']} out")
        if not figures["episodes"]:
            problems.append(f"{figures['case']}: no XOFF episode")
        env.log.info("incast %(case)s: delay %(delay)d, headroom %(headroom)d per group, peak %(peak)d, "
                     "drops %(drops)d, %(sent)d sent, %(emitted)d out, %(episodes)d episodes, %(cycles)d cycles",
                     figures)
    if problems or monitor.problems:
        raise ScoreboardError("incast 8x50G:\n  " + "\n  ".join(problems + monitor.problems))


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def incast_7_to_1_8x50g(dut):
    """1 m, 100 m, 1 km and the longest cable that fits."""
    await incast(dut, every_km=False)


@cocotb.skipif(not LONG, reason="every kilometre up to the longest that fits; run with LTM_LONG=1 make top-tl-test_tl_incast")
@cocotb.test(timeout_time=1_200, timeout_unit="ms")
async def incast_7_to_1_8x50g_every_km(dut):
    """1 m, 100 m and every kilometre from 1 km up to the longest cable that fits."""
    await incast(dut, every_km=True)
