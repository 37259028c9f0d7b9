"""Directed cases from the second review of the plan that the built design can show."""
import random
from dataclasses import replace

import cocotb

from ltm_env.dwrr import share_errors
from ltm_env.env import LtmEnv
from ltm_env.hooks import ReleaseLog
from ltm_env.params import MIN_QUANTUM, Event, Mode, group_of, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.traffic import PacketFactory

# Case 5: weights, offered load per queue as a part of the port's cells, occupancy cap
WEIGHTS = {1: 128, 2: 64}
OFFERED = 0.75
CAP_CELLS = 400
SHARE_TOLERANCE = 0.02
WARMUP_CYCLES = 6_000
MEASURE_CYCLES = 150_000


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def failure_after_admission_among_departures(dut):
    """Case 2: a 36-cell packet fails at its last beat while older packets of its queue
    are popped and older cells of its group are released; the counters read over APB end
    exact. With thresholds not built, every cell is charged as shared, so the headroom form
    of the case (reversal taking headroom first, then shared) cannot be set up yet."""
    env = LtmEnv(dut, seed=101, max_cycles=200_000)
    releases = ReleaseLog(env)
    await env.start_and_init()
    await env.bring_up(Mode.M2X100G)
    env.scoreboard.keep_logs = True
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 6)
    rng = random.Random(101)
    factory = PacketFactory()
    port, tc, src_port, pri = 0, 3, 2, 4
    queue = queue_of(port, tc)
    group = group_of(src_port, pri)

    variants = [("last beat without enq_eop", dict(beats=36, eop_at=36)),
                ("enq_eop one beat early", dict(beats=35)),
                ("last beat without enq_eop", dict(beats=36, eop_at=36)),
                ("enq_eop one beat early", dict(beats=35))]
    for index, (name, shape) in enumerate(variants):
        # Older packets of the same queue and group, some to another port of the group
        plans = []
        for _ in range(16):
            plans += factory.packet(rng.randint(257, 2048), port=port, tc=tc, src_port=src_port, pri=pri)
            plans += factory.packet(rng.randint(1, 1024), port=1, tc=rng.randrange(8),
                                    src_port=src_port, pri=pri)
        env.ingress.send(plans)

        # The failing packet follows, its beats spread so departures fall between them
        failing = factory.packet(9216, port=port, tc=tc, src_port=src_port, pri=pri, **shape)
        start = env.cycle + len(plans) + 20
        failing = [replace(plan, not_before=start + 6 * beat) for beat, plan in enumerate(failing)]
        env.ingress.send(failing)
        env.ingress.send(factory.packet(64, port=port, tc=tc, src_port=src_port, pri=pri))
        await env.wait_until(env.ingress.idle, 3_000, "failing packet sent")

        beats = [entry for entry in env.scoreboard.beat_log if entry[1].serial == failing[0].serial]
        first, last = beats[0][0], beats[-1][0]
        if Event.CELL_COUNT not in beats[-1][3] or Event.ADMIT not in beats[0][3]:
            raise ScoreboardError(f"{name}: the model gave {[entry[3] for entry in beats]}, the test "
                                  f"expects an admission and a cell count failure at the last beat")
        pops = sum(1 for cycle, _, emitted_queue, _, cell_index in env.scoreboard.emit_log
                   if first < cycle <= last and emitted_queue == queue and cell_index == 0)
        released = sum(1 for cycle, _, tag in releases.entries
                       if first < cycle <= last and (tag >> 1) & 0x3F == group)
        env.log.info("%s: %d packets of queue %d popped and %d cells of group %d released during "
                     "its %d beats", name, pops, queue, released, group, len(beats))
        if not pops or not released:
            raise ScoreboardError(f"{name}: no departure fell inside the failing packet "
                                  f"({pops} pops, {released} releases)")

        # Counts with packets still queued, then with everything gone
        if index % 2 == 0:
            env.egress.set_mode("hold", [port])
            for _ in range(4):
                env.ingress.send(factory.packet(rng.randint(1, 9216), port=port, tc=tc,
                                                src_port=src_port, pri=pri))
            await env.quiet(drain=False, queues=[queue], groups=[group])
            env.egress.set_mode("fast", [port])
        await env.quiet(queues="all", groups="all")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def dwrr_shares_128_to_64(dut):
    """Case 5: weights 128 and 64 on two queues of one port, each offered 75% of the port's
    cells and held near 400 cells. The port drains as fast as its slots allow. Fifty rounds
    at the specification's minimum quantum are 177 MB, about 1.4 million cycles at the
    port's 128 bytes per cycle, which does not fit in a few minutes of simulation. The test
    measures over what does fit and prints how many rounds that is."""
    env = LtmEnv(dut, seed=102, max_cycles=WARMUP_CYCLES + MEASURE_CYCLES + 60_000)
    await env.start_and_init()
    mode = Mode.M2X100G
    port = 0
    await env.bring_up(mode)
    for tc, weight in WEIGHTS.items():
        await env.set_weight(queue_of(port, tc), weight)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    port_cells = 1 / 2

    source = PacedSource(env, seed=102)
    flows = [source.add(port, tc, rate=OFFERED * port_cells, cap=CAP_CELLS, lengths=(64, 9216),
                        src_port=tc, pri=tc) for tc in WEIGHTS]
    env.ingress.source = source
    await env.cycles(WARMUP_CYCLES)
    queues = [flow.queue for flow in flows]
    for flow in flows:
        occupancy = source.occupancy(flow.queue)
        if occupancy < CAP_CELLS // 2:
            raise ScoreboardError(f"queue {flow.queue} holds {occupancy} cells after warm-up, so it is "
                                  f"not overloaded")

    # Both queues must stay backlogged through the window
    start = list(env.model.delivered_bytes)
    lowest = {queue: CAP_CELLS for queue in queues}
    for _ in range(MEASURE_CYCLES // 100):
        await env.cycles(100)
        for queue in queues:
            lowest[queue] = min(lowest[queue], source.occupancy(queue))
    delivered = [env.model.delivered_bytes[queue] - start[queue] for queue in range(len(start))]
    source.stopped = True

    weights = list(env.model.config.weight)
    errors = share_errors(delivered, weights, queues)
    total = sum(delivered[queue] for queue in queues)
    round_bytes = sum(WEIGHTS.values()) * MIN_QUANTUM
    shares = ", ".join(f"queue {queue} (weight {weights[queue]}) {delivered[queue] / total:.4f} "
                       f"(error {errors[queue]:.4f})" for queue in queues)
    env.log.info("DWRR over %d cycles, %d bytes, %.2f rounds of %d bytes: %s; lowest occupancy %s",
                 MEASURE_CYCLES, total, total / round_bytes, round_bytes, shares, lowest)
    await env.quiet(limit=60_000, queues="all", groups="all")
    if min(lowest.values()) == 0:
        raise ScoreboardError(f"a queue ran empty during the window: lowest occupancy {lowest}")
    if max(errors.values()) > SHARE_TOLERANCE:
        raise ScoreboardError(f"delivered shares off by more than {SHARE_TOLERANCE:.0%}: {shares}")
