"""Bring-up and quiet-point checks shared by the two-lane top-level tests."""
from . import regs
from .params import NUM_GROUPS, NUM_QUEUES, mode_name
from .scoreboard import ScoreboardError
from .thresholds import Admission, hold_classes


class BuildError(AssertionError):
    pass


async def bring_up(env, mode, credit_depth=None, hold=()):
    """Initialised two-lane block in a breakout mode, every port of it enabled. A one-lane
    build fails here, since none of these tests can run on it."""
    if env.lanes != 2:
        raise BuildError(f"the top has {env.lanes} enqueue lane(s); these tests need the two-lane build")
    await env.start_and_init()
    env.scoreboard.keep_logs = True
    await env.bring_up(mode, credit_depth=credit_depth)
    hold_classes(env, hold)
    admission = Admission(env)
    await env.cycles(8)
    return admission


def recount_queues(model):
    """Each queue's occupancy from the packets the model holds, against its running count."""
    totals = [0] * NUM_QUEUES
    for packet in model.packets.values():
        if not packet.popped:
            totals[packet.queue] += packet.ncells
    problems = []
    for queue in range(NUM_QUEUES):
        kept = model.occ.queue_resv[queue] + model.occ.queue_shared[queue]
        if kept != totals[queue]:
            problems.append(f"model queue {queue}: running count {kept}, its packets hold {totals[queue]}")
    return problems


async def check_sums(env):
    """Pool use registers against the sums of the block's own queue and group counts, and
    the model's running counts against its packets."""
    apb = env.apb
    alloc_enabled = env.ingress.alloc_enabled
    env.ingress.alloc_enabled = False
    await env.cycles(32)
    problems = recount_queues(env.model)
    queue_shared = 0
    for queue in range(NUM_QUEUES):
        queue_shared += (await apb.read_stats_queue(queue))[2]
    group_shared = 0
    for group in range(NUM_GROUPS):
        group_shared += (await apb.read_stats_group(group))[1]
    egress_used = await apb.read_ok(regs.EGRESS_USED)
    ingress_used = await apb.read_ok(regs.INGRESS_USED)
    if egress_used != queue_shared:
        problems.append(f"EGRESS_USED {egress_used}, the queues' shared counts add up to {queue_shared}")
    if ingress_used != group_shared:
        problems.append(f"INGRESS_USED {ingress_used}, the groups' shared counts add up to {group_shared}")
    free = await apb.read_ok(regs.FREE_CELLS)
    env.ingress.alloc_enabled = alloc_enabled
    if free != env.model.expected_free():
        problems.append(f"FREE_CELLS {free}, expected {env.model.expected_free()} (pointer conservation)")
    if problems:
        raise ScoreboardError(f"sums at cycle {env.cycle}:\n  " + "\n  ".join(problems))
    env.log.info("sums at cycle %d: EGRESS_USED %d and INGRESS_USED %d match their queues and groups, "
                 "%d cells free", env.cycle, egress_used, ingress_used, free)


async def quiet(env, admission, limit=40_000):
    """Full quiet point over every queue and group, then the sums."""
    await admission.quiet(queues="all", groups="all", limit=limit)
    await check_sums(env)


def lane_figures(env, mode):
    """Beats per cycle per lane with the cycles of ready and allocation stalls."""
    lines = []
    for lane, stats in enumerate(env.ingress.lane_stats):
        lines.append(f"{mode_name(mode, 2)} lane {lane}: {stats.beats} beats in {stats.cycles} cycles "
                     f"({stats.beats / max(1, stats.cycles):.4f} per cycle), enq_ready low in "
                     f"{stats.ready_low}, alloc_valid low in {stats.alloc_idle} cycles while ready")
    return lines
