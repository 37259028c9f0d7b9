"""Rows of the decision table reached on both lanes of the two-lane build: ECN ramps and steps,
multicast group and id limits, and ports taken out of a mask."""
import cocotb

from ltm_env import regs
from ltm_env.model import ECN_DROP, ECN_MARK, LOSSLESS_DROP
from ltm_env.multicast import start_multicast
from ltm_env.params import MAX_PKT_BYTES, MODE_4X100G, MODE_8X50G, Event, group_of, queue_of
from ltm_env.thresholds import Admission, fail_if, hold_classes
from ltm_env.traffic import PacketFactory, delayed

# One ingress port on each lane
SOURCES = (2, 3)
# Packets this far apart, so each decision sees the counts of the one before
SPACING = 8
EVENT_SETTLE = 16


def spaced(env, packets):
    """Beat plans with each first beat SPACING cycles after the one before."""
    plans = []
    cycle = env.cycle + SPACING
    for packet in packets:
        plans += delayed(packet, cycle)
        cycle += SPACING + len(packet)
    return plans


def ramp_settings(queue, kmin, kmax, pmax, slope, ctrl):
    return [(regs.ecn_kmin(queue), kmin), (regs.ecn_kmax(queue), kmax), (regs.ecn_pmax(queue), pmax),
            (regs.ecn_slope(queue), slope), (regs.ecn_ctrl(queue), ctrl)]


async def send(env, packets, what):
    env.ingress.send(spaced(env, packets))
    await env.wait_until(env.ingress.idle, 40_000, what)
    await env.cycles(EVENT_SETTLE)


async def check_events(env, admission, names, problems):
    """Each event counter against the model, and the model's count above zero for the rows
    the case is built to reach."""
    for name, index, kind in names:
        seen = await admission.counter(index)
        expected = env.model.events[kind]
        env.log.info("%s: counter %d, model %d", name, seen, expected)
        if seen != expected:
            problems.append(f"{name} counter {seen}, the model counts {expected}")
        if not expected:
            problems.append(f"the model counts no {name}, so the case missed its row")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def ecn_ramps_and_steps_on_both_lanes(dut):
    """4x100G with port 3 held, packets from one ingress port of each lane in turn. Class 1
    is on a ramp at one half with drops enabled: ECN-capable packets are marked and the
    others dropped, each by its own draw. Class 2 is a step at 100 cells (ECN_KMAX 40 below
    ECN_KMIN 100): ECN-capable packets are left unmarked below it and always marked at and
    above it. Marks and drops against the model, which resolves each draw at the port."""
    env, multicast = await start_multicast(dut, 701, MODE_4X100G, max_cycles=200_000)
    admission = Admission(env)
    env.egress.set_mode("fast")
    env.scoreboard.keep_logs = True
    port = 3
    hold_classes(env, [port])
    await env.cycles(8)
    ramp, step = queue_of(port, 1), queue_of(port, 2)
    await admission.apply(ramp_settings(ramp, 0, env.num_cells, 32768, 0xFFFF,
                                        regs.ECN_CTRL_ENABLE | regs.ECN_CTRL_DROP)
                          + ramp_settings(step, 100, 40, 65535, 1, regs.ECN_CTRL_ENABLE))
    factory = PacketFactory()
    packets = [factory.packet(256, port=port, tc=1, src_port=SOURCES[index % 2], ect=index // 2 % 2)
               for index in range(64)]
    packets += [factory.packet(1024, port=port, tc=2, src_port=SOURCES[index % 2], ect=1) for index in range(40)]
    await send(env, packets, "ramp and step packets sent")
    hold_classes(env, [port], on=False)
    await multicast.quiet(admission=admission)
    problems = []
    await check_events(env, admission, [("ECN mark", regs.CNT_ECN_MARK, ECN_MARK),
                                        ("ECN drop", regs.CNT_ECN_DROP, ECN_DROP)], problems)
    fail_if(problems, "ECN ramps and steps on both lanes")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def multicast_limits_on_both_lanes(dut):
    """8x50G with every port held and port 7 down, multicast from one ingress port of each lane
    in turn: masks with port 7 in them lose it and are admitted on the rest; a lossy group at
    alpha 0 fails its group check and drops its jumbo multicast; a lossy group with 4 shared
    ids drops a broadcast that needs 7; a lossless group with 4 shared ids and 16 of id
    headroom takes two broadcasts to id headroom and drops the third; a packet to five ports
    keeps five replicas; and a lossless group with alpha 0 and 40 cells of headroom
    takes its first jumbo multicast to headroom and drops the next. Every decision comes
    from the model, the event counters and the quiet point check the block against it."""
    env, multicast = await start_multicast(dut, 702, MODE_8X50G, max_cycles=200_000)
    admission = Admission(env)
    env.egress.set_mode("fast")
    env.scoreboard.keep_logs = True
    hold_classes(env, range(8))
    await env.cycles(8)
    await env.set_port_enable(0x7F)
    lossy_alpha, lossy_ids, lossless_ids, lossless_cells = 1, 2, 3, 4
    # With 2,048 cells in the ingress pool, alpha 0 leaves a group a limit of 16 cells
    settings = [(regs.INGRESS_POOL, 2048)]
    for src_port in SOURCES:
        settings += [(regs.g_alpha(group_of(src_port, lossy_alpha)), 0),
                     (regs.g_mc_ids(group_of(src_port, lossy_ids)), regs.g_mc_ids_value(4, 0)),
                     (regs.g_mc_ids(group_of(src_port, lossless_ids)), regs.g_mc_ids_value(4, 16)),
                     (regs.g_alpha(group_of(src_port, lossless_cells)), 0),
                     (regs.g_headroom(group_of(src_port, lossless_cells)), 40),
                     (regs.lossless(src_port), (1 << lossless_ids) | (1 << lossless_cells))]
    await admission.apply(settings)
    factory = PacketFactory()
    packets = []
    for pri, length, mask, tc in ((0, 512, 0b10000011, 5), (lossy_alpha, MAX_PKT_BYTES, 0b0110, 5),
                                  (lossy_ids, 64, 0x7F, 6), (lossless_ids, 64, 0x7F, 6),
                                  (lossless_ids, 64, 0x7F, 6), (lossless_ids, 64, 0x7F, 6),
                                  (0, 300, 0b11111, 5),
                                  (lossless_cells, MAX_PKT_BYTES, 0b0011, 4),
                                  (lossless_cells, MAX_PKT_BYTES, 0b0011, 4)):
        for src_port in SOURCES:
            packets.append(factory.packet(length, port_mask=mask, tc=tc, src_port=src_port, pri=pri))
    await send(env, packets, "multicast packets sent")
    hold_classes(env, range(8), on=False)
    await multicast.quiet(admission=admission)
    problems = []
    await check_events(env, admission, [("threshold drop", Event.THRESHOLD, Event.THRESHOLD),
                                        ("multicast drop", Event.MCAST, Event.MCAST),
                                        ("lossless drop", regs.CNT_LOSSLESS_DROP, LOSSLESS_DROP)], problems)
    fail_if(problems, "multicast limits on both lanes")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def multicast_replicas_on_ecn_steps(dut):
    """8x50G with every port held, multicast from one ingress port of each lane in turn. The
    class-3 queues of ports 0 and 1 are steps at 0 that drop packets that are not ECN-capable,
    and that of port 2 a step at 0 that marks: a packet to ports 0 and 1 loses both replicas
    and is an ECN drop, one to ports 0 and 4 keeps only port 4's replica, and an ECN-capable
    one to ports 2 and 4 has port 2's replica marked. Decisions and marks against the model."""
    env, multicast = await start_multicast(dut, 703, MODE_8X50G, max_cycles=200_000)
    admission = Admission(env)
    env.egress.set_mode("fast")
    env.scoreboard.keep_logs = True
    hold_classes(env, range(8))
    await env.cycles(8)
    tc = 3
    drop = regs.ECN_CTRL_ENABLE | regs.ECN_CTRL_DROP
    await admission.apply(ramp_settings(queue_of(0, tc), 0, 0, 65535, 1, drop)
                          + ramp_settings(queue_of(1, tc), 0, 0, 65535, 1, drop)
                          + ramp_settings(queue_of(2, tc), 0, 0, 65535, 1, regs.ECN_CTRL_ENABLE))
    factory = PacketFactory()
    packets = []
    for mask, ect in ((0b0011, 0), (0b10001, 0), (0b10100, 1)):
        for src_port in SOURCES:
            packets.append(factory.packet(200, port_mask=mask, tc=tc, src_port=src_port, pri=1, ect=ect))
    await send(env, packets, "multicast packets sent")
    hold_classes(env, range(8), on=False)
    await multicast.quiet(admission=admission)
    problems = []
    await check_events(env, admission, [("ECN mark", regs.CNT_ECN_MARK, ECN_MARK),
                                        ("ECN drop", regs.CNT_ECN_DROP, ECN_DROP)], problems)
    fail_if(problems, "multicast replicas on ECN steps")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def multicast_at_the_egress_pool_end(dut):
    """8x50G with every port held and EGRESS_POOL at 10 cells, multicast from one ingress port
    of each lane in turn, each packet sent once the one before has left. A lossy 4-cell packet
    to four ports passes every queue check and keeps only the replicas of its lowest ports
    that fit in the egress pool, and one whose queues are at alpha 0 fails every queue check
    and is dropped with no replica. Every decision comes from the model."""
    env, multicast = await start_multicast(dut, 704, MODE_8X50G, max_cycles=200_000)
    admission = Admission(env)
    env.egress.set_mode("fast")
    env.scoreboard.keep_logs = True
    tc_short, tc_none = 2, 6
    settings = [(regs.EGRESS_POOL, 10)]
    for port in range(4):
        settings.append((regs.q_alpha(queue_of(port, tc_none)), 0))
    await admission.apply(settings)
    factory = PacketFactory()
    for tc in (tc_short, tc_none):
        for src_port in SOURCES:
            hold_classes(env, range(8))
            await env.cycles(8)
            await send(env, [factory.packet(1024, port_mask=0b1111, tc=tc, src_port=src_port, pri=2)],
                       "multicast packet sent")
            hold_classes(env, range(8), on=False)
            await multicast.quiet(admission=admission)
    problems = []
    await check_events(env, admission, [("threshold drop", Event.THRESHOLD, Event.THRESHOLD)], problems)
    fail_if(problems, "multicast at the egress pool end")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def block_id_pool_on_both_lanes(dut):
    """8x50G with every port held and MC_ID_POOL at 20 ids, broadcasts to ports 0 to 6 from one
    ingress port of each lane in turn. The first two take 14 ids, and each later one needs
    more than the block has left although its group has room, so it is dropped as the model
    says. Once the ports resume, every id comes back."""
    env, multicast = await start_multicast(dut, 705, MODE_8X50G, max_cycles=200_000)
    admission = Admission(env)
    env.egress.set_mode("fast")
    env.scoreboard.keep_logs = True
    hold_classes(env, range(8))
    await env.cycles(8)
    await admission.apply([(regs.MC_ID_POOL, 20)])
    factory = PacketFactory()
    packets = [factory.packet(64, port_mask=0x7F, tc=6, src_port=SOURCES[index % 2], pri=5) for index in range(4)]
    await send(env, packets, "broadcasts sent")
    hold_classes(env, range(8), on=False)
    await multicast.quiet(admission=admission)
    problems = []
    await check_events(env, admission, [("multicast drop", Event.MCAST, Event.MCAST)], problems)
    fail_if(problems, "block id pool on both lanes")
