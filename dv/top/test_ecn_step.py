"""ECN ramps whose ECN_KMAX is at or below ECN_KMIN: a step at ECN_KMIN."""
import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.model import ECN_DROP, ECN_MARK
from ltm_env.params import Event, Mode, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import bring_up, hold_classes
from ltm_env.traffic import PacketFactory

# Packets of one queue this far apart, so the count seen by each decision is exact
SPACING = 6
KMIN = 12
PACKETS = 30
DROPPED = 4


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def step_at_kmin(dut):
    """One held queue has ECN_KMAX below ECN_KMIN and another has them equal, both with a
    zero ECN_PMAX and ECN_SLOPE. Single-cell ECN-capable packets are never marked while
    the queue holds fewer than ECN_KMIN cells and always from there on, and lossy packets
    that are not ECN-capable are always dropped there."""
    env = LtmEnv(dut, seed=411)
    admission = await bring_up(env, Mode.M2X100G, hold=[0])
    factory = PacketFactory()
    below, equal = queue_of(0, 3), queue_of(0, 4)
    settings = []
    for queue, kmax in ((below, 5), (equal, KMIN)):
        settings += [(regs.ecn_kmin(queue), KMIN), (regs.ecn_kmax(queue), kmax), (regs.ecn_pmax(queue), 0),
                     (regs.ecn_slope(queue), 0),
                     (regs.ecn_ctrl(queue), regs.ECN_CTRL_ENABLE | regs.ECN_CTRL_DROP)]
    await admission.apply(settings)

    start = env.cycle + 8
    for index in range(PACKETS):
        plans = factory.packet(256, port=0, tc=3, src_port=0, ect=1)
        plans += factory.packet(256, port=0, tc=4, src_port=1, ect=1)
        plans[0].not_before = start + SPACING * index
        env.ingress.send(plans)
    await admission.quiet(drain=False, queues="all", groups="all")
    for _ in range(DROPPED):
        env.ingress.send(factory.packet(256, port=0, tc=3, src_port=2, ect=0))
    await admission.quiet(drain=False, queues="all", groups="all")

    events = env.model.events
    expected_marks = 2 * (PACKETS - KMIN)
    marks = await admission.counter(regs.CNT_ECN_MARK)
    drops = await admission.counter(regs.CNT_ECN_DROP)
    env.log.info("step ramps: %d marks and %d ECN drops counted, model %d and %d, %d admitted",
                 marks, drops, events[ECN_MARK], events[ECN_DROP], events[Event.ADMIT])
    problems = []
    if env.model.unresolved():
        problems.append(f"{len(env.model.unresolved())} outcomes left open on a step ramp")
    if events[ECN_MARK] != expected_marks or marks != expected_marks:
        problems.append(f"{marks} marks counted and {events[ECN_MARK]} in the model, expected {expected_marks}")
    if events[ECN_DROP] != DROPPED or drops != DROPPED:
        problems.append(f"{drops} ECN drops counted and {events[ECN_DROP]} in the model, expected {DROPPED}")
    if problems:
        raise ScoreboardError("; ".join(problems))
    hold_classes(env, [0], on=False)
    await admission.quiet(queues="all", groups="all")
