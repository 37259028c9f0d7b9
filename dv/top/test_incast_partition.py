"""7:1 incast at every cable length with the buffer partitioned in the ingress view alone."""
import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.params import MAX_PKT_BYTES, MAX_PKT_CELLS, Event, group_of
from ltm_env.partition import in_flight_cells, ingress_pool_left
from ltm_env.pfc import LineSource, PfcMonitor, headroom_cells, round_trip_cycles
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import bring_up, hold_classes
from test_incast import BACKGROUND_PORT, MODE, PRI, SOURCES, LosslessCount, run_case

# (name, cable in metres, cycles the target class is held at the start, PFC_QUANTA,
# PFC_REFRESH), as in the incast test, with the headroom of the cable itself. The largest
# headroom goes first, so each case only adds background to the larger pool it leaves.
CASES = [
    ("10 km", 10_000, 2_000, 0xFFFF, 65_536),
    ("1 km", 1_000, 2_000, 0xFFFF, 65_536),
    ("100 m", 100, 0, 1_000, 2_000),
    ("1 m", 1, 0, 1_000, 2_000),
]
BACKGROUND_PORTS = range(1, 8)
# Lossy fill in bytes per cycle, near the enqueue port's rate
FILL_RATE = 240.0
# Single-cell frames that top the pool up once the jumbo frames stop fitting
TOP_UP_FRAMES = 48
FILL_LIMIT = 60_000


def case_headroom(metres):
    return headroom_cells(round_trip_cycles(metres), MAX_PKT_BYTES, MODE)


async def fill_background(env, admission, seed):
    """Lossy frames from one group without a limit into the held ports until the ingress
    pool is full to the cell."""
    model = env.model
    free = model.pool_free()[1]
    per_port = free // MAX_PKT_CELLS // len(BACKGROUND_PORTS) + 2
    background = LineSource(env, seed=seed)
    for port in BACKGROUND_PORTS:
        background.add(BACKGROUND_PORT, 0, port, 0, FILL_RATE / len(BACKGROUND_PORTS),
                       (MAX_PKT_BYTES, MAX_PKT_BYTES), limit=per_port, honour_pause=False)
    env.ingress.source = background
    await admission.quiet(drain=False, queues="all", groups="all", limit=FILL_LIMIT)
    small = LineSource(env, seed=seed + 1)
    small.add(BACKGROUND_PORT, 0, BACKGROUND_PORTS[0], 0, FILL_RATE, (256, 256), limit=TOP_UP_FRAMES,
              honour_pause=False)
    env.ingress.source = small
    await admission.quiet(drain=False, queues="all", groups="all", limit=FILL_LIMIT)
    return model.pool_free()[1]


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def incast_ingress_partition(dut):
    """Every cable length with its own headroom and the largest ingress pool the partition
    allows, the egress pool at NUM_CELLS and lossy background filling the ingress pool to
    the cell: no lossless drop, every lossless packet out, and alloc_valid never low while
    the ingress side asks for an address."""
    env = LtmEnv(dut, seed=511, max_cycles=1_500_000)
    admission = await bring_up(env, MODE, hold=[])
    monitor = PfcMonitor(env)
    counter = LosslessCount(env)
    hold_classes(env, BACKGROUND_PORTS, classes=[0])
    groups = [group_of(src_port, PRI) for src_port in SOURCES]
    in_flight = in_flight_cells(env.ingress)
    settings = [(regs.EGRESS_POOL, env.num_cells)]
    for src_port, group in zip(SOURCES, groups):
        settings += [(regs.lossless(src_port), 1 << PRI), (regs.g_alpha(group), 5), (regs.g_xon_hyst(group), 0)]
    await admission.apply(settings)
    for group in groups:
        env.model.lenient[group] = 8

    results = []
    problems = []
    for index, (name, metres, hold, quanta, refresh) in enumerate(CASES):
        headroom = case_headroom(metres)
        pool = ingress_pool_left(env.num_cells, headroom * len(groups), in_flight)
        await admission.apply([(regs.INGRESS_POOL, pool)] + [(regs.g_headroom(group), headroom) for group in groups])
        left = await fill_background(env, admission, 512 + index)
        env.log.info("%s: ingress pool %d cells (7 x %d headroom, %d in flight), background holds %d, %d free "
                     "in the pool, %d lossy frames dropped so far", name, pool, headroom, in_flight,
                     env.model.occ.ingress_used(), left, env.model.events[Event.THRESHOLD])
        if left:
            problems.append(f"{name}: the background left {left} cells of the ingress pool free")
        env.ingress.stats.clear()
        figures = await run_case(env, admission, monitor, counter, name, metres, metres, hold, quanta, refresh)
        figures.update(pool=pool, alloc_idle=env.ingress.stats.alloc_idle)
        results.append(figures)

    hold_classes(env, BACKGROUND_PORTS, on=False, classes=[0])
    await admission.quiet(queues="all", groups="all", limit=80_000)

    for figures in results:
        if figures["drops"] or figures["model_drops"] or figures["emitted"] != figures["sent"]:
            problems.append(f"{figures['case']}: {figures['drops']} lossless drops counted, {figures['sent']} sent "
                            f"and {figures['emitted']} out")
        if figures["alloc_idle"]:
            problems.append(f"{figures['case']}: alloc_valid low in {figures['alloc_idle']} cycles in which the "
                            f"ingress side asked for an address")
        if not figures["episodes"]:
            problems.append(f"{figures['case']}: no XOFF episode")
    env.log.info("%-8s %8s %9s %8s %10s %6s %10s", "case", "delay", "headroom", "pool", "peak use", "drops",
                 "alloc low")
    for figures in results:
        env.log.info("%-8s %8d %9d %8d %10d %6d %10d", figures["case"], figures["delay"], figures["headroom"],
                     figures["pool"], figures["peak_read"], figures["drops"], figures["alloc_idle"])
    if problems or monitor.problems:
        raise ScoreboardError("incast with the ingress partition:\n  " + "\n  ".join(problems + monitor.problems))
