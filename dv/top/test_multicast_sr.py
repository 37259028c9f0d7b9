"""The second review's multicast cases, SR-4 and SR-3."""
import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.model import LOSSLESS_DROP
from ltm_env.multicast import McastSource, Multicast, check_ids, line_rate_cells, split_ids_word
from ltm_env.params import Event, Mode, group_of
from ltm_env.pfc import id_headroom
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import Admission, first_beat, hold_classes
from ltm_env.traffic import PacketFactory

CLOCK_HZ = 384e6
BROADCAST_PPS = 37.2e6
LOSSLESS_PRI = 3
HEADROOM = 400
# Cycles after which the link partner applies a pause, cable and MAC response together
RESPONSE_DELAY = 64
# Admission to pfc_xoff for a packet that puts its group into XOFF
XOFF_RAISE_CYCLES = 8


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
    ports take eight replica ids each for one cell. The group's id headroom is sized by the
    specification for the link partner's response delay, and the shared id pool holds the
    other ids. XOFF must come with the broadcast that leaves the shared ids without room
    for another, the source stops within the round trip, and no packet is dropped. Then
    the pause ends, every packet leaves and the group returns to XON."""
    env = LtmEnv(dut, seed=412, max_cycles=200_000)
    multicast = Multicast(env)
    await env.start_and_init()
    mode = Mode.M8X25G
    await env.bring_up(mode)
    admission = Admission(env)
    model = env.model
    src_port, pri, tc = 0, 5, 5
    group = group_of(src_port, pri)
    hold_classes(env, range(8))
    env.egress.set_mode("fast")
    env.link.follow_pfc = True
    env.link.response_delay = RESPONSE_DELAY
    env.scoreboard.keep_logs = True
    ids = id_headroom(RESPONSE_DELAY, mode)
    pool = model.num_replicas - ids
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.g_headroom(group), HEADROOM),
                           (regs.MC_ID_POOL, pool),
                           (regs.g_mc_ids(group), regs.g_mc_ids_value(model.num_replicas, ids))])
    watch = {"xoff": None, "decided": None, "first_drop": None}

    def listener(cycle, xoff, send, quanta):
        if watch["xoff"] is None and (xoff >> group) & 1:
            watch["xoff"] = cycle
            watch["decided"] = len(model.decisions)
        if watch["first_drop"] is None and model.events[Event.MCAST] + model.events[LOSSLESS_DROP]:
            watch["first_drop"] = cycle

    env.link.listeners.append(listener)
    await env.cycles(70)

    factory = PacketFactory()
    packets = (model.num_replicas // 8) * 3 // 2
    # The broadcast that leaves the shared ids with room below 8
    trigger = (pool - 8) // 8 + 1

    def broadcasts():
        for _ in range(packets):
            yield factory.packet(64, port_mask=0xFF, tc=tc, src_port=src_port, pri=pri)
            for _ in range(9):
                yield []

    env.ingress.stats.clear()
    env.ingress.source = broadcasts()
    await env.wait_until(lambda: watch["xoff"] is not None, trigger * 10 + 2_000, "XOFF of the broadcasting group")
    # Nothing moves now: the ports are paused and so is the source
    await env.cycles(2 * (RESPONSE_DELAY + 8) + 400)
    await check_ids(env)
    problems = []
    mcast_drops = await env.apb.read_ok(regs.counter(Event.MCAST))
    lossless_drops = await env.apb.read_ok(regs.counter(regs.CNT_LOSSLESS_DROP))
    sent = len(model.decisions)
    held = split_ids_word(await env.apb.read_ok(regs.g_mc_ids_used(group)))
    env.log.info("SR-3 with ports paused: id pool %d, id headroom %d; %d broadcasts taken, %d multicast drops, "
                 "%d lossless drops, XOFF at cycle %s after %s decisions, ids held (shared, headroom) %s",
                 pool, ids, sent, mcast_drops, lossless_drops, watch["xoff"], watch["decided"], held)
    if mcast_drops or lossless_drops:
        problems.append(f"{mcast_drops} lossless broadcasts dropped as multicast drops and {lossless_drops} "
                        f"as lossless drops with all ports paused")
    if watch["xoff"] is None:
        problems.append(f"pfc_xoff bit {group} never rose")
    else:
        raised_by = model.decisions[trigger - 1]
        start = first_beat(env, raised_by.serial)
        if watch["decided"] != trigger or watch["xoff"] > start + XOFF_RAISE_CYCLES:
            problems.append(f"pfc_xoff bit {group} rose at cycle {watch['xoff']} after {watch['decided']} "
                            f"broadcasts, expected within {XOFF_RAISE_CYCLES} cycles of broadcast {trigger} "
                            f"(first beat at {start}), which leaves the shared ids room {pool - 8 * trigger}")
        if watch["first_drop"] is not None and watch["first_drop"] < watch["xoff"]:
            problems.append(f"first drop at cycle {watch['first_drop']}, XOFF only at {watch['xoff']}")
    if held[1] > ids or held[0] != 8 * trigger:
        problems.append(f"ids held (shared, headroom) {held}, expected {8 * trigger} shared and at most {ids} "
                        f"in headroom")

    # Pause ends: the source resumes after XON and every packet leaves
    hold_classes(env, range(8), on=False)
    await env.wait_until(lambda: len(model.decisions) == packets or model.events[Event.MCAST]
                         + model.events[LOSSLESS_DROP], packets * 12 + 20_000, "every broadcast taken")
    await multicast.quiet(admission=admission, limit=80_000)
    outcomes = [packet.dropped for packet in model.decisions]
    if True in outcomes:
        first = outcomes.index(True)
        env.log.info("SR-3: the first drop was broadcast %d of %d, with %d replicas admitted before it; %d "
                     "replica ids in the build", first, len(outcomes), 8 * first, model.num_replicas)
    if model.events[Event.MCAST] + model.events[LOSSLESS_DROP]:
        problems.append(f"the model has {model.events[Event.MCAST]} multicast and {model.events[LOSSLESS_DROP]} "
                        f"lossless drops")
    fail_if(problems, "SR-3")
