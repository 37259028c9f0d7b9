"""Timing of pfc_xoff, pfc_send and pfc_quanta at the ports."""
import random

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks, DirectApb, ReleaseLog
from ltm_env.model import ECN_DROP, ECN_MARK, LOSSLESS_DROP
from ltm_env.params import MAX_PKT_BYTES, Mode, group_of
from ltm_env.pfc import (LineSource, PfcMonitor, headroom_cells, own_frame_cycles, port_bytes_per_cycle,
                         quantum_cycles, round_trip_cycles)
from ltm_env.pins import read
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import bring_up, fail_if, first_beat, hold_classes
from ltm_env.traffic import PacketFactory

XOFF_RAISE_CYCLES = 8
XON_CYCLES = 72
RELEASE_LANDS = 3
# A hysteresis above every limit of the test, so that only an empty group returns to XON
EMPTY_ONLY_HYST = 4000
# Under load the model sees a pop when the packet's first cell leaves, up to five jumbo
# descriptors later, and a count may lag four cycles of charges: close calls within this
# many cells go to the ports
LOAD_MARGIN = 360
# A refresh already due when a commit lowers PFC_REFRESH goes out within this many cycles
REFRESH_COMMIT_CYCLES = 8
LOAD_CYCLES = 18_000






async def fill_to_xoff(env, factory, src_port, pri, port, tc, length):
    """Packets of one group until the model puts it in XOFF; returns the last serial."""
    group = group_of(src_port, pri)
    for _ in range(400):
        env.ingress.send(factory.packet(length, port=port, tc=tc, src_port=src_port, pri=pri))
        await env.wait_until(env.ingress.idle, 200, "packet sent")
        if env.model.xoff[group] == {True}:
            return factory.serial
        await env.cycles(20)
    raise ScoreboardError(f"group {group} never reached XOFF in the model: {env.model.group_counts(group)}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def xoff_and_xon_timing(dut):
    """Each ingress port in 8x25G: a group driven into XOFF by shared cells or by headroom
    raises pfc_xoff and pfc_send within 8 cycles of its first beat; once drained it returns
    to XON within 72 cycles, with a frame that clears its bit."""
    env = LtmEnv(dut, seed=301, max_cycles=400_000)
    admission = await bring_up(env, Mode.M8X25G, hold=range(8))
    monitor = PfcMonitor(env)
    releases = ReleaseLog(env)
    rng = random.Random(301)
    factory = PacketFactory()
    problems = []
    figures = []

    for src_port in range(8):
        pri = rng.randrange(8)
        group = group_of(src_port, pri)
        port = rng.randrange(8)
        tc = rng.randrange(8)
        through_headroom = src_port % 2 == 1
        await admission.apply([(regs.lossless(src_port), (1 << pri) | (1 << ((pri + 3) % 8))),
                               (regs.INGRESS_POOL, 4096), (regs.g_alpha(group), 2 if through_headroom else 3),
                               (regs.g_headroom(group), 80), (regs.g_xon_hyst(group), EMPTY_ONLY_HYST)])
        length = MAX_PKT_BYTES if through_headroom else rng.choice([256, 700, 1500])
        env.ingress.stats.clear()
        serial = await fill_to_xoff(env, factory, src_port, pri, port, tc, length)
        first = first_beat(env, serial)
        await env.cycles(XOFF_RAISE_CYCLES + 4)
        rise = monitor.change_after(group, 1, first)
        pulse = monitor.pulse_after(src_port, first)
        counts = env.model.group_counts(group)
        if rise is None or rise - first > XOFF_RAISE_CYCLES:
            problems.append(f"group {group} {counts}: pfc_xoff rose at {rise}, first beat accepted at {first}")
        if pulse is None or pulse - first > XOFF_RAISE_CYCLES:
            problems.append(f"group {group} {counts}: pfc_send of port {src_port} at {pulse}, first beat at {first}")
        if env.ingress.stats.ready_low:
            problems.append(f"enq_ready low in {env.ingress.stats.ready_low} cycles, admission stalled")

        # Drain and XON
        hold_classes(env, [port], on=False)
        await env.wait_until(lambda: sum(env.model.group_counts(group)) == 0 and not env.egress.releases,
                             10_000, "group drained")
        last = max(cycle for cycle, _, tag in releases.entries if (tag >> 1) & 0x3F == group)
        await env.cycles(XON_CYCLES + 16)
        fall = monitor.change_after(group, 0, first)
        xon_frame = None if fall is None else monitor.pulse_after(src_port, fall, cleared_bit=pri)
        if fall is None or fall - last > XON_CYCLES + RELEASE_LANDS or fall < last:
            problems.append(f"group {group}: XON at {fall}, last release driven at {last}")
        if xon_frame is None or xon_frame - fall > 2:
            problems.append(f"group {group}: pfc_send with bit {pri} clear at {xon_frame}, XON at {fall}")
        figures.append((group, "headroom" if through_headroom else "shared", counts,
                        None if rise is None else rise - first, None if fall is None else fall - last))
        await admission.quiet(queues="all", groups="all")
        hold_classes(env, [port], on=True)
        await env.cycles(8)

    for group, path, counts, raise_cycles, xon_cycles in figures:
        env.log.info("group %d via %s %s: XOFF %s cycles after the first beat, XON %s cycles after the "
                     "last release", group, path, counts, raise_cycles, xon_cycles)
    fail_if(problems + monitor.problems, "XOFF and XON timing")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def refresh_and_quanta(dut):
    """While XOFF holds, a frame every PFC_REFRESH cycles with PFC_QUANTA on pfc_quanta;
    no refresh once the vector is back at zero."""
    env = LtmEnv(dut, seed=302, max_cycles=200_000)
    admission = await bring_up(env, Mode.M4X50G, hold=range(4))
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    problems = []
    refresh = {0: 300, 5: 1_111}
    quanta = {0: 0x1234, 5: 0x00FF}
    settings = []
    for port in range(8):
        settings += [(regs.pfc_quanta(port), quanta.get(port, 0x8000 + port)),
                     (regs.pfc_refresh(port), refresh.get(port, 50_000))]
    for src_port in refresh:
        group = group_of(src_port, 2)
        settings += [(regs.lossless(src_port), 1 << 2), (regs.g_alpha(group), 0), (regs.g_headroom(group), 200)]
    # Limit 16 of 2,048 free, so each jumbo goes to headroom
    settings.append((regs.INGRESS_POOL, 2048))
    await admission.apply(settings)
    await env.cycles(4)
    seen = read(dut.pfc_quanta)
    for port in range(8):
        if (seen >> (16 * port)) & 0xFFFF != quanta.get(port, 0x8000 + port):
            problems.append(f"pfc_quanta of port {port} is 0x{(seen >> (16 * port)) & 0xFFFF:04x} after the "
                            f"commit, expected 0x{quanta.get(port, 0x8000 + port):04x}")

    for src_port in refresh:
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=src_port % 4, tc=2, src_port=src_port, pri=2))
    await env.wait_until(env.ingress.idle, 500, "packets sent")
    start = env.cycle
    await env.cycles(4_000)
    for src_port, period in refresh.items():
        pulses = [cycle for cycle, port, vector, _ in monitor.pulses if port == src_port and cycle >= start - 50]
        gaps = sorted({b - a for a, b in zip(pulses, pulses[1:])})
        env.log.info("port %d: %d frames, gaps %s, PFC_REFRESH %d", src_port, len(pulses), gaps, period)
        if gaps != [period]:
            problems.append(f"port {src_port}: frames {gaps} cycles apart while XOFF holds, PFC_REFRESH {period}")
        if len(pulses) < 4_000 // period:
            problems.append(f"port {src_port}: only {len(pulses)} frames in 4,000 cycles")

    # While XOFF holds, one commit lowers port 5's refresh below the time since its last frame
    # and gives port 0 new quanta: port 5 sends at once, port 0's next frame carries them
    await env.wait_until(lambda: env.cycle - monitor.pulses_of(5)[-1][0] >= 600, 2_000, "port 5 between frames")
    since = env.cycle - monitor.pulses_of(5)[-1][0]
    await admission.write(regs.pfc_refresh(5), 200)
    await admission.write(regs.pfc_quanta(0), 0x4321)
    hooks = CycleHooks(env)
    direct = DirectApb(env, hooks)
    direct.start(regs.COMMIT, 1)
    hooks.samplers.append(lambda cycle: direct.result is not None and (admission.model.commit() or True))
    await env.wait_until(lambda: direct.result is not None, 32, "commit")
    access = direct.result["end"] - 1
    await env.cycles(1_000)
    first = monitor.pulse_after(5, access)
    later = monitor.pulses_of(5, access if first is None else first - 1)
    gaps = sorted({b[0] - a[0] for a, b in zip(later, later[1:])})
    frames = [frame for frame in monitor.pulses_of(0, access)]
    env.log.info("PFC_REFRESH of port 5 lowered to 200 at %d cycles after its last frame: next frame %s cycles "
                 "after the commit, then gaps %s; port 0 frames after the commit carry %s", since + 8,
                 None if first is None else first - access, gaps, sorted({frame[3] for frame in frames}))
    if first is None or first - access > REFRESH_COMMIT_CYCLES:
        problems.append(f"port 5: PFC_REFRESH lowered to 200 while {since}+ cycles had passed since its last "
                        f"frame, next frame {None if first is None else first - access} cycles after the commit")
    if gaps != [200]:
        problems.append(f"port 5: frames {gaps} cycles apart after PFC_REFRESH 200 was committed")
    if not frames or any(frame[3] != 0x4321 for frame in frames):
        problems.append(f"port 0: frames after the commit {frames}, expected quanta 0x4321")

    hold_classes(env, range(4), on=False)
    await admission.quiet(queues="all", groups="all")
    end = env.cycle
    await env.cycles(1_500)
    for src_port in refresh:
        late = [cycle for cycle, port, vector, _ in monitor.pulses if port == src_port and cycle > end]
        if late:
            problems.append(f"port {src_port}: frames at {late} after its vector returned to zero")
        last = monitor.pulses_of(src_port)
        if not last or last[-1][2] != 0:
            problems.append(f"port {src_port}: last frame {last[-1] if last else None} does not clear the vector")
    fail_if(problems + monitor.problems, "refresh and quanta")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def xon_when_the_limit_rises(dut):
    """A lossless group in XOFF at its shared limit, with its own cells held, returns to XON
    within 72 cycles once releases of another group raise its limit above shared plus the
    hysteresis, and not before."""
    env = LtmEnv(dut, seed=305, max_cycles=200_000)
    admission = await bring_up(env, Mode.M2X100G, hold=range(2))
    monitor = PfcMonitor(env)
    releases = ReleaseLog(env)
    factory = PacketFactory()
    src_port, pri, hysteresis, code, pool = 1, 4, 10, 4, 2000
    group, lossy = group_of(src_port, pri), group_of(6, 0)
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.INGRESS_POOL, pool),
                           (regs.g_alpha(group), code), (regs.g_xon_hyst(group), hysteresis),
                           (regs.g_headroom(group), 100)])
    for _ in range(40):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=1, tc=0, src_port=6, pri=0))
    await admission.quiet(drain=False, queues="all", groups="all")
    await fill_to_xoff(env, factory, src_port, pri, 0, 4, 256)
    await admission.quiet(drain=False, queues="all", groups="all")
    shared = env.model.occ.group_shared[group]
    used = env.model.occ.ingress_used()
    if not monitor.level_at(group, env.cycle) or env.model.occ.group_headroom[group]:
        raise ScoreboardError(f"setup: group {group} {env.model.group_counts(group)}, pfc_xoff 0x{monitor.xoff:x}")

    start = env.cycle
    hold_classes(env, [1], on=False)
    await env.wait_until(lambda: not env.model.occ.group_shared[lossy] and not env.egress.releases, 20_000,
                         "lossy group drained")
    await env.cycles(XON_CYCLES + 16)
    # First lossy release after which the rule gives XON, from the counts the block sees
    met = None
    for cycle, _, tag in releases.entries:
        if (tag >> 1) & 0x3F != lossy or cycle < start:
            continue
        used -= 1
        if shared + hysteresis < ((pool - used) << code) >> 7:
            met = cycle + RELEASE_LANDS
            break
    fall = monitor.change_after(group, 0, start)
    env.log.info("group %d with %d shared cells: the rule gives XON from cycle %s, pfc_xoff fell at %s", group,
                 shared, met, fall)
    problems = list(monitor.problems)
    if met is None:
        problems.append("the lossy releases never raised the limit far enough")
    elif fall is None or fall - met > XON_CYCLES or fall < met - RELEASE_LANDS:
        problems.append(f"group {group}: XON at {fall}, the rule holds from {met} (bound {XON_CYCLES} cycles)")
    hold_classes(env, [0], on=False)
    await admission.quiet(queues="all", groups="all")
    fail_if(problems, "XON when the limit rises")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def lossy_and_mask_changes(dut):
    """A lossy group over its limit never shows on pfc_xoff. Made lossless by a commit, it
    is shown within 72 cycles with a frame; removed again by a commit, it is cleared with a
    frame."""
    env = LtmEnv(dut, seed=303, max_cycles=200_000)
    admission = await bring_up(env, Mode.M2X100G, hold=range(2))
    hooks = CycleHooks(env)
    direct = DirectApb(env, hooks)
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    problems = []
    src_port, pri = 6, 5
    group = group_of(src_port, pri)
    await admission.apply([(regs.g_alpha(group), 2), (regs.INGRESS_POOL, 2000),
                           (regs.lossless(src_port), 1 << 1)])
    # The lossy group takes one jumbo under its limit, then other traffic shrinks the limit
    env.ingress.send(factory.packet(MAX_PKT_BYTES, port=1, tc=5, src_port=src_port, pri=pri))
    for _ in range(40):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=1, tc=0, src_port=0, pri=0))
    await admission.quiet(drain=False, queues="all", groups="all")
    if env.model.xoff[group] != {True}:
        raise ScoreboardError(f"setup: lossy group {group} {env.model.group_counts(group)} not over its limit "
                              f"{env.model.group_limit(group)}")
    if monitor.xoff:
        problems.append(f"pfc_xoff 0x{monitor.xoff:016x} with only a lossy group over its limit")

    for mask, level in ((1 << 1) | (1 << pri), 1), (1 << 1, 0):
        await admission.write(regs.lossless(src_port), mask)
        await env.cycles(4)
        direct.start(regs.COMMIT, 1)
        await env.wait_until(lambda: direct.result is not None, 32, "commit")
        access = direct.result["end"] - 1
        direct.result = None
        admission.model.commit()
        monitor.commit_seen(access)
        await env.cycles(XON_CYCLES + 8)
        change = monitor.change_after(group, level, access)
        pulse = monitor.pulse_after(src_port, access)
        env.log.info("LOSSLESS 0x%02x committed at %d: pfc_xoff bit %d to %d at %s, frame at %s", mask, access,
                     group, level, change, pulse)
        if change is None or change - access > XON_CYCLES:
            problems.append(f"LOSSLESS 0x{mask:02x}: pfc_xoff bit {group} to {level} at {change}, commit at {access}")
        if pulse is None or (change is not None and abs(pulse - change) > 2):
            problems.append(f"LOSSLESS 0x{mask:02x}: frame at {pulse}, bit changed at {change}")
    hold_classes(env, range(2), on=False)
    await admission.quiet(queues="all", groups="all")
    fail_if(problems + monitor.problems, "lossy priorities and mask changes")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def pfc_and_ecn_under_load(dut):
    """4x50G with every port congested at line rate: lossless flows from four ports, one
    class 4:1 into port 0, lossy flows with ECN marking and dropping. The frame rules hold
    throughout, no lossless packet is lost with the specification's headroom for 100 m and
    64-byte frames, and the ECN outcomes seen at egress add up to the event counters.

    Departures reach the model a few cycles after the block here, so decisions close to a
    ramp edge or the headroom limit are left to the ports, and the counts are compared once
    everything has drained."""
    env = LtmEnv(dut, seed=304, max_cycles=400_000)
    mode = Mode.M4X50G
    admission = await bring_up(env, mode, hold=[])
    monitor = PfcMonitor(env)
    delay = round_trip_cycles(100) + own_frame_cycles(mode)
    headroom = headroom_cells(round_trip_cycles(100), 64, mode)
    lossless_pris = (3, 5)
    settings = [(regs.EGRESS_POOL, 7000), (regs.INGRESS_POOL, 7000)]
    for src_port in range(4):
        settings.append((regs.lossless(src_port), sum(1 << pri for pri in lossless_pris)))
        for pri in lossless_pris:
            group = group_of(src_port, pri)
            settings += [(regs.g_alpha(group), 1), (regs.g_headroom(group), headroom),
                         (regs.g_xon_hyst(group), 36)]
            env.model.lenient[group] = LOAD_MARGIN
    for port in range(4):
        for tc in range(8):
            queue = port * 8 + tc
            settings += [(regs.ecn_kmin(queue), 100), (regs.ecn_kmax(queue), 800), (regs.ecn_pmax(queue), 50000),
                         (regs.ecn_slope(queue), 71), (regs.ecn_ctrl(queue), regs.ECN_CTRL_ENABLE | regs.ECN_CTRL_DROP)]
    await admission.apply(settings)
    env.model.ecn_margin = LOAD_MARGIN
    env.link.follow_frames(delay, quantum_cycles(mode))
    env.egress.set_mode("line")

    source = LineSource(env, seed=304)
    rate = port_bytes_per_cycle(mode)
    for src_port in range(4):
        source.add(src_port, 3, (src_port + 1) % 4, 3, rate / 2, (64, MAX_PKT_BYTES))
        source.add(src_port, 5, 0, 5, rate / 2, (64, MAX_PKT_BYTES))
    for src_port in range(4, 8):
        source.add(src_port, 0, src_port % 4, 0, rate, (64, 4_000), honour_pause=False, ect=0.3)
    env.ingress.source = source
    await env.cycles(LOAD_CYCLES)
    source.stopped = True
    env.egress.set_mode("fast")
    await admission.quiet(queues="all", groups="all", limit=200_000)

    events = env.model.events
    drops = await admission.counter(regs.CNT_LOSSLESS_DROP)
    paused = sum(flow.paused_cycles for flow in source.flows if flow.pri in lossless_pris)
    env.log.info("under load: %d packets sent, %d PFC frames, %d cycles of paused lossless flows, %d ECN marks, "
                 "%d ECN drops, %d close calls left to the ports, lossless drops %d, headroom %d per group",
                 sum(flow.sent_packets for flow in source.flows), len(monitor.pulses), paused, events[ECN_MARK],
                 events[ECN_DROP], len(admission.resolved_drops) + len(admission.marks), drops, headroom)
    problems = list(monitor.problems)
    if drops or events[LOSSLESS_DROP]:
        problems.append(f"{drops} lossless drops counted, {events[LOSSLESS_DROP]} in the model")
    if not paused or not events[ECN_MARK] or not events[ECN_DROP]:
        problems.append(f"load too light: {paused} paused cycles, {events[ECN_MARK]} marks, {events[ECN_DROP]} drops")
    fail_if(problems, "PFC and ECN under load")



@cocotb.test(timeout_time=20, timeout_unit="ms")
async def refresh_every_priority(dut):
    """Two ingress ports with four lossless priorities each, together all eight, every
    group in XOFF through headroom: while the vectors hold, each port sends a frame every
    PFC_REFRESH cycles with all its four bits and its committed quanta, and clears its
    vector with one frame once the groups drain."""
    env = LtmEnv(dut, seed=306, max_cycles=200_000)
    admission = await bring_up(env, Mode.M2X100G, hold=range(2))
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    problems = []
    # LOSSLESS takes at most four priorities per port
    lossless = {6: 0x33, 7: 0xCC}
    refresh = {6: 240, 7: 333}
    quanta = {6: 0x0ABC, 7: 0x7001}
    settings = [(regs.INGRESS_POOL, 2048)]
    for src_port, mask in lossless.items():
        settings += [(regs.lossless(src_port), mask), (regs.pfc_quanta(src_port), quanta[src_port]),
                     (regs.pfc_refresh(src_port), refresh[src_port])]
        for pri in range(8):
            if (mask >> pri) & 1:
                group = group_of(src_port, pri)
                settings += [(regs.g_alpha(group), 0), (regs.g_headroom(group), 200)]
    await admission.apply(settings)

    # Limit 16 of 2,048 free, so each jumbo goes to headroom and holds its group in XOFF
    groups = []
    for src_port, mask in lossless.items():
        for pri in range(8):
            if (mask >> pri) & 1:
                groups.append(group_of(src_port, pri))
                env.ingress.send(factory.packet(MAX_PKT_BYTES, port=pri % 2, tc=pri, src_port=src_port, pri=pri))
    await env.wait_until(env.ingress.idle, 2_000, "packets sent")
    await env.wait_until(lambda: all(env.model.xoff[group] == {True} for group in groups), 200,
                         "every group in XOFF in the model")
    await env.cycles(XOFF_RAISE_CYCLES + 4)
    start = env.cycle
    window = 8 * max(refresh.values()) + 40
    await env.cycles(window)
    for src_port, period in refresh.items():
        pulses = monitor.pulses_of(src_port, start)
        gaps = sorted({b[0] - a[0] for a, b in zip(pulses, pulses[1:])})
        vectors = sorted({pulse[2] for pulse in pulses})
        env.log.info("port %d with priorities 0x%02x in XOFF: %d frames, gaps %s, vectors %s, PFC_REFRESH %d",
                     src_port, lossless[src_port], len(pulses), gaps, [f"0x{vector:02x}" for vector in vectors],
                     period)
        if gaps != [period]:
            problems.append(f"port {src_port}: frames {gaps} cycles apart while XOFF holds, PFC_REFRESH {period}")
        if len(pulses) < window // period:
            problems.append(f"port {src_port}: {len(pulses)} frames in {window} cycles, PFC_REFRESH {period}")
        if vectors != [lossless[src_port]]:
            problems.append(f"port {src_port}: refresh frames carry {vectors}, priorities "
                            f"0x{lossless[src_port]:02x} are in XOFF")
        if any(pulse[3] != quanta[src_port] for pulse in pulses):
            problems.append(f"port {src_port}: frame quanta {sorted({pulse[3] for pulse in pulses})}, "
                            f"committed 0x{quanta[src_port]:04x}")

    hold_classes(env, range(2), on=False)
    await admission.quiet(queues="all", groups="all")
    end = env.cycle
    await env.cycles(2 * max(refresh.values()))
    for src_port in refresh:
        last = monitor.pulses_of(src_port)
        if not last or last[-1][2] != 0:
            problems.append(f"port {src_port}: last frame {last[-1] if last else None} does not clear the vector")
        if monitor.pulses_of(src_port, end):
            problems.append(f"port {src_port}: frames {monitor.pulses_of(src_port, end)} after the vector cleared")
    fail_if(problems + monitor.problems, "refresh of every priority")
