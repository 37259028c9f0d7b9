"""The second review's multicast cases, SR-4 and SR-3."""
import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.model import LOSSLESS_DROP
from ltm_env.multicast import McastSource, Multicast, line_rate_cells
from ltm_env.params import Event, Mode, group_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import Admission, hold_classes
from ltm_env.traffic import PacketFactory

CLOCK_HZ = 384e6
BROADCAST_PPS = 37.2e6
LOSSLESS_PRI = 3
HEADROOM = 400


def fail_if(problems, what):
    if problems:
        raise ScoreboardError(f"{what}:\n  " + "\n  ".join(problems))


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def sr4_lossy_broadcast_beside_lossless_unicast(dut):
    """8x25G: ingress port 0 broadcasts lossy 64-byte packets at 37.2 Mpps to ports 1 to 7,
    and ports 1 to 7 each send lossless 64-byte unicast at line rate. No lossless packet is
    lost, the broadcasts that find no room are counted as multicast drops, and enq_ready
    never stalls the sources."""
    env = LtmEnv(dut, seed=411, max_cycles=160_000)
    multicast = Multicast(env)
    await env.start_and_init()
    mode = Mode.M8X25G
    await env.bring_up(mode)
    admission = Admission(env)
    settings = []
    for port in range(1, 8):
        settings += [(regs.lossless(port), 1 << LOSSLESS_PRI),
                     (regs.g_headroom(group_of(port, LOSSLESS_PRI)), HEADROOM)]
    await admission.apply(settings)
    env.egress.set_mode("line")
    env.egress.release_delay = (1, 40)

    source = McastSource(env, seed=411)
    rate = BROADCAST_PPS / CLOCK_HZ
    broadcast = source.add_mask(0xFE, 0, rate=rate, cap=1 << 30, lengths=(64, 64), src_port=0, pri=0)
    unicast = [source.add(port, LOSSLESS_PRI, rate=line_rate_cells(mode, 64), cap=1 << 30, lengths=(64, 64),
                          src_port=port, pri=LOSSLESS_PRI)
               for port in range(1, 8)]
    env.ingress.stats.clear()
    env.ingress.source = source
    await env.cycles(10_000)
    source.stopped = True
    await env.wait_until(env.ingress.idle, 2_000, "sources stopped")
    stats = env.ingress.stats
    cycles, ready_low, beats = stats.cycles, stats.ready_low, stats.beats

    await multicast.quiet(admission=admission, limit=80_000)
    model = env.model
    problems = []
    if ready_low:
        problems.append(f"enq_ready low in {ready_low} of {cycles} cycles")
    lossless_drops = await env.apb.read_ok(regs.counter(regs.CNT_LOSSLESS_DROP))
    if lossless_drops:
        problems.append(f"CNT_LOSSLESS_DROP is {lossless_drops}")
    offered = sum(flow.offered_packets for flow in unicast)
    delivered = sum(model.delivered_bytes[port * 8 + LOSSLESS_PRI] for port in range(1, 8)) // 64
    if delivered != offered:
        problems.append(f"{offered} lossless packets offered, {delivered} delivered")
    mcast_drops = model.events[Event.MCAST]
    env.log.info("SR-4: %d cycles, %d beats, %d lossless packets offered and delivered, %d broadcasts "
                 "offered, %d admitted, %d dropped as multicast drops (%s)", cycles, beats, offered,
                 broadcast.offered_packets, broadcast.offered_packets - mcast_drops, mcast_drops,
                 multicast.stats())
    if model.events[LOSSLESS_DROP]:
        problems.append(f"the model dropped {model.events[LOSSLESS_DROP]} lossless packets")
    fail_if(problems, "SR-4")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def sr3_lossless_multicast_to_paused_ports(dut):
    """8x25G with every class of every port paused: lossless 64-byte broadcasts to all eight
    ports use eight replica ids each for one cell. XOFF of the group must come before the ids
    run out, the source stops, and no lossless packet is dropped. Then the pause ends and
    every packet leaves."""
    env = LtmEnv(dut, seed=412, max_cycles=200_000)
    multicast = Multicast(env)
    await env.start_and_init()
    mode = Mode.M8X25G
    await env.bring_up(mode)
    admission = Admission(env)
    src_port, pri, tc = 0, 5, 5
    group = group_of(src_port, pri)
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.g_headroom(group), HEADROOM)])
    hold_classes(env, range(8))
    env.egress.set_mode("fast")
    env.link.follow_pfc = True
    env.link.response_delay = 64
    model = env.model
    watch = {"xoff": None, "replicas": None, "first_drop": None}

    def listener(cycle, xoff, send, quanta):
        if watch["xoff"] is None and (xoff >> group) & 1:
            watch["xoff"] = cycle
            watch["replicas"] = sum(packet.rcount for packet in model.mcast.values())
        if watch["first_drop"] is None and model.events[Event.MCAST] + model.events[LOSSLESS_DROP]:
            watch["first_drop"] = cycle

    env.link.listeners.append(listener)
    await env.cycles(70)

    factory = PacketFactory()
    packets = (model.num_replicas // 8) * 3 // 2

    def broadcasts():
        for _ in range(packets):
            yield factory.packet(64, port_mask=0xFF, tc=tc, src_port=src_port, pri=pri)
            for _ in range(9):
                yield []

    env.ingress.stats.clear()
    env.ingress.source = broadcasts()
    await env.cycles(packets * 10 + 2_000)
    problems = []
    mcast_drops = await env.apb.read_ok(regs.counter(Event.MCAST))
    lossless_drops = await env.apb.read_ok(regs.counter(regs.CNT_LOSSLESS_DROP))
    sent = len(model.decisions)
    env.log.info("SR-3 with ports paused: %d broadcasts taken, %d multicast drops, %d lossless drops, "
                 "XOFF at cycle %s with %s replicas held, first drop at %s", sent, mcast_drops,
                 lossless_drops, watch["xoff"], watch["replicas"], watch["first_drop"])
    if mcast_drops or lossless_drops:
        problems.append(f"{mcast_drops} lossless broadcasts dropped as multicast drops and {lossless_drops} "
                        f"as lossless drops with all ports paused (specification, rules for later work: "
                        f"replica ids)")
    if watch["xoff"] is None:
        problems.append(f"pfc_xoff bit {group} never rose while {model.num_replicas} replica ids were used up")
    elif watch["first_drop"] is not None and watch["first_drop"] < watch["xoff"]:
        problems.append(f"first drop at cycle {watch['first_drop']}, XOFF only at {watch['xoff']}")

    # Pause ends: every admitted packet leaves
    hold_classes(env, range(8), on=False)
    await multicast.quiet(admission=admission, limit=80_000)
    outcomes = [packet.dropped for packet in model.decisions]
    if True in outcomes:
        first = outcomes.index(True)
        env.log.info("SR-3: the first drop was broadcast %d of %d, with %d replicas admitted before it; %d "
                     "replica ids in the build", first, len(outcomes), 8 * first, model.num_replicas)
    fail_if(problems, "SR-3")
