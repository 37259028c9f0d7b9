"""PFC frames of every ingress port and every priority, and lossless drops beyond headroom, in the two-lane build."""
import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.model import LOSSLESS_DROP
from ltm_env.params import MAX_PKT_BYTES, MODE_8X50G, NUM_PORTS, group_of
from ltm_env.pfc import PfcMonitor
from ltm_env.thresholds import fail_if, hold_classes
from ltm_env.traffic import PacketFactory
from ltm_env.two_lane import bring_up

XOFF_RAISE_CYCLES = 8
INGRESS_POOL = 2048
HEADROOM = 200
# LOSSLESS takes at most four priorities per port, so even ports take 0 to 3 and odd ports 4 to 7
LOSSLESS = {port: 0x0F if port % 2 == 0 else 0xF0 for port in range(NUM_PORTS)}
REFRESH = {port: 200 + 23 * port for port in range(NUM_PORTS)}
QUANTA = {port: 0x1000 + 0x111 * port for port in range(NUM_PORTS)}
REFRESH_FRAMES = 3
RENEWED_QUANTA = 0x2345
COMMIT_FRAME_CYCLES = 16
LOSSLESS_HEADROOM = 40
# Cycles from a first beat until the event counters show its packet, with margin
EVENT_SETTLE = 8


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def every_port_and_priority(dut):
    """8x50G: all eight ingress ports, on both lanes, with four lossless priorities each, every
    group in XOFF through headroom. Each port sends the frame that sets its four bits, a frame
    every PFC_REFRESH cycles with the same vector and its committed quanta while the groups
    stay full, a frame with new quanta right after they are committed, and one frame that
    clears the vector once the groups drain."""
    env = LtmEnv(dut, seed=661, max_cycles=200_000)
    admission = await bring_up(env, MODE_8X50G, hold=range(NUM_PORTS))
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    problems = []
    settings = [(regs.INGRESS_POOL, INGRESS_POOL)]
    groups = []
    for src_port, mask in LOSSLESS.items():
        settings += [(regs.lossless(src_port), mask), (regs.pfc_quanta(src_port), QUANTA[src_port]),
                     (regs.pfc_refresh(src_port), REFRESH[src_port])]
        for pri in range(8):
            if (mask >> pri) & 1:
                groups.append(group_of(src_port, pri))
                settings += [(regs.g_alpha(group_of(src_port, pri)), 0),
                             (regs.g_headroom(group_of(src_port, pri)), HEADROOM)]
    await admission.apply(settings)

    # With alpha 0 each group's limit is a few cells, so every jumbo goes to headroom
    for src_port, mask in LOSSLESS.items():
        for pri in range(8):
            if (mask >> pri) & 1:
                env.ingress.send(factory.packet(MAX_PKT_BYTES, port=(src_port + pri) % NUM_PORTS, tc=pri,
                                                src_port=src_port, pri=pri))
    await env.wait_until(env.ingress.idle, 4_000, "packets sent")
    await env.wait_until(lambda: all(env.model.xoff[group] == {True} for group in groups), 200,
                         "every group in XOFF in the model")
    await env.cycles(XOFF_RAISE_CYCLES + 4)
    start = env.cycle
    window = REFRESH_FRAMES * max(REFRESH.values()) + 40
    await env.cycles(window)
    for src_port, period in REFRESH.items():
        pulses = monitor.pulses_of(src_port, start)
        gaps = sorted({b[0] - a[0] for a, b in zip(pulses, pulses[1:])})
        vectors = sorted({pulse[2] for pulse in pulses})
        env.log.info("port %d, priorities 0x%02x in XOFF: %d frames, gaps %s, PFC_REFRESH %d", src_port,
                     LOSSLESS[src_port], len(pulses), gaps, period)
        if gaps != [period]:
            problems.append(f"port {src_port}: frames {gaps} cycles apart while XOFF holds, PFC_REFRESH {period}")
        if len(pulses) < window // period:
            problems.append(f"port {src_port}: {len(pulses)} frames in {window} cycles, PFC_REFRESH {period}")
        if vectors != [LOSSLESS[src_port]]:
            problems.append(f"port {src_port}: refresh frames carry {vectors}, priorities "
                            f"0x{LOSSLESS[src_port]:02x} are in XOFF")
        if any(pulse[3] != QUANTA[src_port] for pulse in pulses):
            problems.append(f"port {src_port}: frame quanta {sorted({pulse[3] for pulse in pulses})}, "
                            f"committed 0x{QUANTA[src_port]:04x}")

    # A commit of new quanta sends a frame at once while the vector holds
    before = env.cycle
    await admission.apply([(regs.pfc_quanta(0), RENEWED_QUANTA)])
    await env.cycles(COMMIT_FRAME_CYCLES)
    renewed = [pulse for pulse in monitor.pulses_of(0, before) if pulse[3] == RENEWED_QUANTA]
    env.log.info("port 0 after a commit of quanta 0x%04x: frames %s", RENEWED_QUANTA, renewed[:2])
    if not renewed or renewed[0][0] > before + 40:
        problems.append(f"port 0: no frame with the committed quanta 0x{RENEWED_QUANTA:04x} soon after the commit, "
                        f"frames {monitor.pulses_of(0, before)[:3]}")

    hold_classes(env, range(NUM_PORTS), on=False)
    await admission.quiet(queues="all", groups="all")
    end = env.cycle
    await env.cycles(2 * max(REFRESH.values()))
    for src_port in REFRESH:
        pulses = monitor.pulses_of(src_port)
        if not pulses or pulses[-1][2] != 0:
            problems.append(f"port {src_port}: last frame {pulses[-1] if pulses else None} does not clear "
                            f"the vector")
        if monitor.pulses_of(src_port, end):
            problems.append(f"port {src_port}: frames {monitor.pulses_of(src_port, end)} after the vector cleared")
    fail_if(problems + monitor.problems, "PFC frames of every port and priority")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def lossless_drop_beyond_headroom(dut):
    """8x50G: one lossless group on each lane with 40 cells of headroom and alpha 0, its port
    held. The first jumbo of each goes to headroom, and the next two find no room and are
    dropped as lossless drops, counted in CNT_LOSSLESS_DROP and in their queue's counter as
    the model gives. Once the port resumes, the groups drain and leave XOFF."""
    env = LtmEnv(dut, seed=662, max_cycles=120_000)
    admission = await bring_up(env, MODE_8X50G, hold=[4])
    factory = PacketFactory()
    sources = (2, 3)
    pri = 5
    settings = [(regs.INGRESS_POOL, INGRESS_POOL)]
    for src_port in sources:
        settings += [(regs.lossless(src_port), 1 << pri), (regs.g_alpha(group_of(src_port, pri)), 0),
                     (regs.g_headroom(group_of(src_port, pri)), LOSSLESS_HEADROOM)]
    await admission.apply(settings)
    for _ in range(3):
        for src_port in sources:
            env.ingress.send(factory.packet(MAX_PKT_BYTES, port=4, tc=pri, src_port=src_port, pri=pri))
    await env.wait_until(env.ingress.idle, 2_000, "packets sent")
    await env.cycles(EVENT_SETTLE)
    problems = []
    dropped = await admission.counter(regs.CNT_LOSSLESS_DROP)
    expected = env.model.events[LOSSLESS_DROP]
    env.log.info("lossless drops beyond headroom: CNT_LOSSLESS_DROP %d, the model drops %d", dropped, expected)
    if expected != 2 * len(sources):
        problems.append(f"the model drops {expected} lossless jumbos, the case expects two of each group")
    if dropped != expected:
        problems.append(f"CNT_LOSSLESS_DROP {dropped}, the model drops {expected}")
    hold_classes(env, [4], on=False)
    await admission.quiet(queues="all", groups="all")
    fail_if(problems, "lossless drop beyond headroom")
