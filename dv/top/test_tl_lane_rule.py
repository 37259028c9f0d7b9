"""Lane 1's decision beside lane 0's packet of the same cycle, near the end of a small egress pool."""
import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.params import MODE_4X100G, MODE_8X50G, Event, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import fail_if, hold_classes
from ltm_env.traffic import PacketFactory, delayed
from ltm_env.two_lane import bring_up, check_sums

EGRESS_POOL = 10
PORTS = (0, 1, 2, 3)
# Queue minimum of 4 cells
MIN_QUEUE = queue_of(1, 3)
# Dynamic limit equal to the egress free count (alpha 1)
ALPHA_QUEUE = queue_of(2, 5)
SETTINGS = [(regs.EGRESS_POOL, EGRESS_POOL), (regs.q_min(MIN_QUEUE), 4), (regs.q_alpha(ALPHA_QUEUE), 7)]

ADMIT = [Event.ADMIT]
DROP = [Event.THRESHOLD]
OWN_FAIL = [Event.ADMIT, Event.CELL_COUNT]


def packet(cells, queue=queue_of(0, 0), **fields):
    return dict(length=cells * 256, port=queue // 8, tc=queue % 8, **fields)


def first_beat_only(cells, queue=queue_of(0, 0)):
    """A single beat with eop whose length needs more cells: it fails at its own first beat."""
    return packet(cells, queue, beats=1, eop_at=0)


# Name, lane 0's packet, lane 1's packet, and the outcomes the interface document gives each
# (Two-lane build, Decisions). Every pair starts with the egress pool empty.
PAIRS = [
    ("different queues, lane 1 fills the pool", packet(6), packet(4, queue_of(1, 0)), ADMIT, ADMIT),
    ("different queues, lane 1 one cell over", packet(6), packet(5, queue_of(1, 0)), ADMIT, DROP),
    ("lane 0 dropped at the egress pool still counts", packet(12), packet(1, queue_of(1, 0)), DROP, DROP),
    ("lane 0 discarded counts nothing", packet(12, discard=1), packet(10, queue_of(1, 0)), [Event.DISCARD], ADMIT),
    ("same queue, lane 1 over the dynamic limit", packet(4, ALPHA_QUEUE), packet(3, ALPHA_QUEUE), ADMIT, DROP),
    ("same queue, lane 1 at the dynamic limit", packet(4, ALPHA_QUEUE), packet(2, ALPHA_QUEUE), ADMIT, ADMIT),
    ("lane 0 fails at its first beat, lane 1 one cell over", first_beat_only(6), packet(5, queue_of(1, 0)),
     OWN_FAIL, DROP),
    ("lane 0 fails at its first beat, lane 1 fits", first_beat_only(6), packet(4, queue_of(1, 0)), OWN_FAIL, ADMIT),
    ("lane 0 all reserved, lane 1 one cell over", packet(4, MIN_QUEUE), packet(7, queue_of(1, 0)), ADMIT, DROP),
    ("lane 0 all reserved, lane 1 fits", packet(4, MIN_QUEUE), packet(6, queue_of(1, 0)), ADMIT, ADMIT),
    ("lane 0 partly reserved, lane 1 one cell over", packet(6, MIN_QUEUE), packet(5, queue_of(1, 0)), ADMIT, DROP),
    ("lane 0 partly reserved, lane 1 fits", packet(6, MIN_QUEUE), packet(4, queue_of(1, 0)), ADMIT, ADMIT),
    ("same queue, lane 0 all reserved, lane 1 one cell over", packet(4, MIN_QUEUE), packet(7, MIN_QUEUE),
     ADMIT, DROP),
    ("same queue, lane 0 all reserved, lane 1 fits", packet(4, MIN_QUEUE), packet(6, MIN_QUEUE), ADMIT, ADMIT),
    ("lane 0 fails at its first beat to the reserved queue, lane 1 one cell over", first_beat_only(3, MIN_QUEUE),
     packet(12, MIN_QUEUE), OWN_FAIL, DROP),
    ("lane 0 fails at its first beat to the reserved queue, lane 1 takes the minimum", first_beat_only(3, MIN_QUEUE),
     packet(11, MIN_QUEUE), OWN_FAIL, ADMIT),
]


def names(events):
    return [getattr(event, "name", event) for event in events]


def model_events(env, serial):
    return [event for _, plan, _, events in env.scoreboard.beat_log if plan.serial == serial for event in events]


async def run_pair(env, admission, factory, pair, ports, problems):
    """One pair of first beats in one cycle, its outcomes against the model and the
    interface, then the pair drained."""
    name, first, second, expected_first, expected_second = pair
    await env.wait_until(env.ingress.idle, 2_000, "previous pair sent")
    cycle = env.cycle + 8
    plans = [delayed(factory.packet(src_port=lane, pri=lane, **fields), cycle)
             for lane, fields in enumerate((first, second))]
    env.ingress.send(plans[0] + plans[1])
    await admission.quiet(drain=False)
    starts = [cycle for cycle, plan, _, _ in env.scoreboard.beat_log
              if plan.sop and plan.serial in (plans[0][0].serial, plans[1][0].serial)]
    if len(starts) != 2 or starts[0] != starts[1]:
        problems.append(f"{name}: first beats accepted in cycles {starts}, the case needs one cycle")
    seen = [model_events(env, plan[0].serial) for plan in plans]
    if seen != [expected_first, expected_second]:
        problems.append(f"{name}: the model decides {names(seen[0])} and {names(seen[1])}, the interface "
                        f"document {names(expected_first)} and {names(expected_second)}")
    if env.model.unresolved():
        problems.append(f"{name}: {len(env.model.unresolved())} decisions left open by the model")
    env.log.info("%s: lane 0 %s, lane 1 %s, EGRESS_USED %d", name, names(seen[0]), names(seen[1]),
                 env.model.occ.egress_used())
    hold_classes(env, ports, on=False)
    await env.wait_until(lambda: env.model.idle() and env.egress.idle(), 5_000, f"{name}: drained")
    hold_classes(env, ports)
    await env.cycles(8)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def lane_one_beside_lane_zero(dut):
    """4x100G with EGRESS_POOL at 10 cells and every port held: for each pair of first beats
    in one cycle, the held queues' counts, the pool use and every event counter against the
    model, then the pair drained and its cells checked as they leave. The model's outcomes
    must be those the interface gives."""
    env = LtmEnv(dut, seed=1101, max_cycles=200_000)
    admission = await bring_up(env, MODE_4X100G, hold=PORTS)
    await admission.apply(SETTINGS)
    await env.cycles(8)
    factory = PacketFactory()
    problems = []
    for pair in PAIRS:
        await run_pair(env, admission, factory, pair, PORTS, problems)
    fail_if(problems, "stimulus and model")
    await admission.quiet(queues="all", groups="all")
    await check_sums(env)
    if env.model.events[Event.THRESHOLD] != sum(pair[3:].count(DROP) for pair in PAIRS):
        raise ScoreboardError(f"{env.model.events[Event.THRESHOLD]} threshold drops in the model")


# Queue 56 with a minimum of 59 cells and alpha code 0 (1/128), only port 7 up
RESERVED_QUEUE = queue_of(7, 0)
RESERVED_SETTINGS = [(regs.EGRESS_POOL, 4_096), (regs.q_min(RESERVED_QUEUE), 59),
                     (regs.q_alpha(RESERVED_QUEUE), 0)]
RESERVED_PAIR = ("same queue, lane 0 all reserved, lane 1 split under the minimum",
                 packet(33, RESERVED_QUEUE), packet(32, RESERVED_QUEUE), ADMIT, ADMIT)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def lane_one_split_beside_lane_zero(dut):
    """8x50G, lane 0 takes 33 reserved cells of queue 56 and lane 1 splits 26 reserved and 6
    shared in the same cycle. Lane 0's exact charge stands in the limit that lane 1 checks, so
    both are admitted, where all of lane 0's cells as shared would drop lane 1."""
    env = LtmEnv(dut, seed=1102, max_cycles=200_000)
    admission = await bring_up(env, MODE_8X50G, hold=(7,))
    await env.set_port_enable(1 << 7)
    await admission.apply(RESERVED_SETTINGS)
    await env.cycles(8)
    problems = []
    await run_pair(env, admission, PacketFactory(), RESERVED_PAIR, (7,), problems)
    fail_if(problems, "stimulus and model")
    await admission.quiet(queues="all", groups="all")
    await check_sums(env)
