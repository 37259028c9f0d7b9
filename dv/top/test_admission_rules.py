"""ECN ramps whose end lies below their start, and admission decisions around a PORT_ENABLE write."""
import cocotb

from ltm_env import regs
from ltm_env.counters import Q_ENQ_PKTS, QueueCounters
from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks, DirectApb
from ltm_env.model import ECN_DROP, ECN_MARK, ECN_ONE, ecn_probability
from ltm_env.multicast import start_multicast
from ltm_env.params import NUM_PORTS, Event, Mode, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import Admission, bring_up, fail_if, first_beat, hold_classes
from ltm_env.traffic import PacketFactory

# Packets of one queue at least this far apart, so the count each decision sees is exact
SPACING = 5
# A decision sees the new PORT_ENABLE from a first beat accepted this many cycles after the
# write's access cycle, and the old one up to the cycle before
ENABLE_SEEN_AFTER = 1
# Packets offered one per cycle around the write, and where in the run the access cycle falls
WINDOW = 16
ACCESS_AT = 6


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ramp_end_below_start(dut):
    """ECN_KMAX below ECN_KMIN, equal to it, and 0 with ECN_KMIN above: single-cell packets
    to held queues step the count from 0 past both ends. ECN-capable packets are marked and
    lossy ones that are not are dropped exactly where the interface rule puts the
    probability at 65536, and never where it puts 0 (every outcome is certain here)."""
    env = LtmEnv(dut, seed=541, max_cycles=200_000)
    admission = await bring_up(env, Mode.M2X100G, hold=[0, 1])
    factory = PacketFactory()
    # (class, ECN_KMIN, ECN_KMAX, ECN_PMAX, ECN_SLOPE)
    ramps = [(0, 40, 20, 30000, 1500), (1, 25, 25, 65535, 2000), (2, 30, 0, 500, 10), (3, 12, 11, 65535, 65535)]
    settings = []
    for tc, kmin, kmax, pmax, slope in ramps:
        for port in (0, 1):
            queue = queue_of(port, tc)
            ctrl = regs.ECN_CTRL_ENABLE if port == 0 else regs.ECN_CTRL_DROP
            settings += [(regs.ecn_kmin(queue), kmin), (regs.ecn_kmax(queue), kmax), (regs.ecn_pmax(queue), pmax),
                         (regs.ecn_slope(queue), slope), (regs.ecn_ctrl(queue), ctrl)]
    await admission.apply(settings)
    for tc, kmin, kmax, pmax, slope in ramps:
        for count in range(max(kmin, kmax) + 8):
            probability = ecn_probability(count, kmin, kmax, pmax, slope)
            if 1 < probability < ECN_ONE:
                raise ScoreboardError(f"model: ramp {kmin} to {kmax} gives {probability} at count {count}, "
                                      f"which a draw would decide")

    # Marks on port 0, drops on port 1, one packet per ramp and port in each step. A step
    # lasts as long as its packets take to send plus SPACING, so no queue's packets bunch up.
    start = env.cycle + 8
    step_cycles = 2 * len(ramps) + SPACING
    steps = max(max(kmin, kmax) for _, kmin, kmax, _, _ in ramps) + 8
    for step in range(steps):
        for index, (tc, kmin, kmax, _, _) in enumerate(ramps):
            if step >= max(kmin, kmax) + 8:
                continue
            marked = factory.packet(256, port=0, tc=tc, src_port=index, ect=1)
            marked[0].not_before = start + step_cycles * step
            env.ingress.send(marked)
            dropped = factory.packet(256, port=1, tc=tc, src_port=index + 4)
            dropped[0].not_before = start + step_cycles * step
            env.ingress.send(dropped)
    await env.wait_until(env.ingress.idle, 40_000, "packets sent")
    problems = []
    for queue in {queue_of(port, tc) for port in (0, 1) for tc, _, _, _, _ in ramps}:
        cycles = sorted(cycle for cycle, plan, _, _ in env.scoreboard.beat_log
                        if plan.sop and queue_of(plan.port_mask.bit_length() - 1, plan.tc) == queue)
        gap = min(b - a for a, b in zip(cycles, cycles[1:]))
        if gap < SPACING:
            problems.append(f"queue {queue}: two packets {gap} cycles apart, the count seen may lag")
    fail_if(problems, "packet spacing")
    await admission.quiet(drain=False, queues="all", groups="all", limit=40_000)
    model = env.model
    env.log.info("ramps with the end below the start: %d marks, %d ECN drops, %d admitted", model.events[ECN_MARK],
                 model.events[ECN_DROP], model.events[Event.ADMIT])
    hold_classes(env, [0, 1], on=False)
    await admission.quiet(queues="all", groups="all", limit=40_000)


class EnableWindow:
    """Decisions of packets around a PORT_ENABLE write: the old enable before the cycle the
    interface names, the new one from it."""

    def __init__(self, env, old, new):
        self.env = env
        self.model = env.model
        self.old = old
        self.new = new
        self.access = None
        self.on_beat = self.model.on_beat
        self.model.on_beat = self.beating

    def beating(self, beat, serial=None):
        config = self.model.config
        if self.access is not None and self.env.cycle >= self.access + ENABLE_SEEN_AFTER:
            config.port_enable = self.new
        else:
            config.port_enable = self.old
        return self.on_beat(beat, serial)

    def close(self):
        self.model.on_beat = self.on_beat
        self.model.config.port_enable = self.new


async def enable_window(env, hooks, direct, factory, new, ports, masks=None):
    """Single-cell packets one per cycle, each to its own class of the ports (or of the
    masks, taken in turn), around a PORT_ENABLE write. Returns (first-beat cycle minus the
    access cycle, queue of the first port) per packet."""
    old = env.model.config.port_enable
    window = EnableWindow(env, old, new)
    plans = []
    queues = []
    for index in range(WINDOW):
        if masks is None:
            mask = 1 << ports[index % len(ports)]
            tc = index // len(ports)
        else:
            mask = masks[index % len(masks)]
            tc = index // len(masks)
        queues.append(queue_of((mask & -mask).bit_length() - 1, tc))
        plans += factory.packet(256, port_mask=mask, tc=tc, src_port=index % 8, pri=tc)
    first = plans[0].serial
    start = env.cycle + 8
    for index, plan in enumerate(plans):
        plan.not_before = start + index
    launch_cycle = start + ACCESS_AT - 1

    def launch(cycle):
        if cycle >= launch_cycle:
            direct.start(regs.PORT_ENABLE, new, cycle=cycle)
            return True
        return False

    hooks.drivers.append(launch)
    window.access = launch_cycle + 1
    env.ingress.send(plans)
    await env.wait_until(lambda: direct.result is not None and env.ingress.idle(), 200, "window and write")
    await env.cycles(16)
    window.close()
    result = direct.result
    if result["error"] or result["end"] - 1 != window.access:
        raise ScoreboardError(f"PORT_ENABLE write {result}, planned access cycle {window.access}")
    for port in range(NUM_PORTS):
        if (old >> port) & 1 and not (new >> port) & 1:
            env.port_down_cycle[port] = window.access
            env.model.port_down(port)
            env.egress.set_mode("fast", [port], stall_prob=0.0)
    return [(first_beat(env, serial) - window.access, queue)
            for serial, queue in zip(range(first, first + WINDOW), queues)]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def decisions_around_port_enable(dut):
    """4x50G: ports 2 and 3 enabled by a PORT_ENABLE write while single-cell packets to
    their sixteen queues arrive one per cycle, then taken down the same way. Each packet is
    dropped as port down or admitted by the cycle its first beat was accepted, against the
    cycle from which the interface says a decision sees the new enable: the enabled ports'
    packets are held and leave in order, and the disabled ports' queue counters show each
    packet's outcome."""
    env = LtmEnv(dut, seed=542, max_cycles=200_000)
    await env.start_and_init()
    env.scoreboard.keep_logs = True
    await env.set_mode(Mode.M4X50G)
    await env.set_port_enable(0b0011)
    admission = Admission(env)
    counters = QueueCounters(env)
    hooks = CycleHooks(env)
    direct = DirectApb(env, hooks)
    factory = PacketFactory()
    problems = []
    ports = [2, 3]
    hold_classes(env, ports)
    await env.cycles(8)

    # Enable: packets before the boundary are port-down drops, the rest wait in their queues
    offsets = await enable_window(env, hooks, direct, factory, 0b1111, ports)
    await admission.quiet(drain=False, queues="all", groups="all")
    admitted = [offset for offset, queue in offsets if env.model.pending[queue]]
    env.log.info("enable: first beats at %s cycles from the access cycle, admitted from %s", [o for o, _ in offsets],
                 admitted[:1])
    hold_classes(env, ports, on=False)
    await admission.quiet(queues="all", groups="all")
    hold_classes(env, ports)
    await env.cycles(8)

    # Disable: packets before the boundary are admitted and drained with the port
    counts_before = {queue: counters.counts[queue][Q_ENQ_PKTS] for queue in range(64)}
    offsets = await enable_window(env, hooks, direct, factory, 0b0011, ports)
    await env.finish_flushes(ports=ports)
    hold_classes(env, ports, on=False)
    await admission.quiet(queues="all", groups="all")
    for offset, queue in offsets:
        seen = await counters.read(queue, Q_ENQ_PKTS)
        expected = counters.counts[queue][Q_ENQ_PKTS]
        if seen != expected:
            problems.append(f"queue {queue}, first beat {offset} cycles from the access cycle: Q_ENQ_PKTS {seen}, "
                            f"expected {expected} ({expected - counts_before[queue]} in this window)")
    await counters.check(problems, queues=[queue_of(port, tc) for port in ports for tc in range(8)])
    fail_if(problems, "decisions around PORT_ENABLE")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def multicast_masks_around_port_enable(dut):
    """4x50G with every class held: packets to masks of ports 0 and 2 and of ports 1, 2 and
    3, one per cycle, each to its own class, while ports 2 and 3 are taken down. A packet
    decided with the old enables is multicast, and its replica on port 0 or 1 leaves with
    mcast set in its tag and its replica count, while one decided with the new enables is a
    unicast packet to the port left. Then the two ports are enabled again and the same masks
    go from unicast to multicast."""
    env, multicast = await start_multicast(dut, 543, Mode.M4X50G, max_cycles=120_000)
    admission = Admission(env)
    env.scoreboard.keep_logs = True
    hooks = CycleHooks(env)
    direct = DirectApb(env, hooks)
    factory = PacketFactory()
    masks = [0b0101, 0b1110]
    hold_classes(env, range(4))
    await env.cycles(8)

    for new in (0b0011, 0b1111):
        offsets = await enable_window(env, hooks, direct, factory, new, [], masks=masks)
        if new == 0b0011:
            await env.finish_flushes(ports=[2, 3])
        kinds = []
        for offset, queue in offsets:
            entries = env.model.pending[queue]
            kinds.append((offset, type(entries[-1]).__name__ if entries else None))
        env.log.info("PORT_ENABLE 0x%x: model decisions by first-beat offset %s", new, kinds)
        hold_classes(env, range(4), on=False)
        await multicast.quiet(admission=admission)
        hold_classes(env, range(4))
        await env.cycles(80)
    env.log.info("multicast model: %s", multicast.stats())
