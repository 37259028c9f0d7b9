"""Queue flush in mid-traffic: flushed packets freed inside, nothing leaked, and the other
queues of the port keep their rate (DR-4)."""
import random

import cocotb

from ltm_env import regs
from ltm_env.egress import FRAME_OVERHEAD_BYTES
from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks, DirectApb, EmitLog
from ltm_env.maintenance import (FreedEarly, free_queue, read_flush_done, start_flush,
                                 wait_flush_done)
from ltm_env.params import Mode, line_rate_bytes_per_cycle, ports_of_mode, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.traffic import PacketFactory

# The line-rate queue must keep this part of its rate while the flush runs
RATE_KEPT = 0.98


async def settle_queue(env, emits, queue, quiet_cycles=1_000, limit=20_000):
    """Wait until a queue has started no packet for a while and none of it is in progress."""
    port = queue // 8

    def settled():
        packet = env.model.in_progress[port]
        return (env.cycle - emits.last.get(queue, 0) > quiet_cycles
                and (packet is None or packet.queue != queue))

    await env.wait_until(settled, limit, f"queue {queue} quiet")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def flush_with_port_frozen(dut):
    """With the port out of credit, the packets already scheduled are known exactly from
    Q_PACKETS: they still leave and every other packet of the queue is freed."""
    env = LtmEnv(dut, seed=71, max_cycles=120_000)
    freed_early = FreedEarly(env)
    await env.start_and_init()
    await env.bring_up(Mode.M2X100G)
    rng = random.Random(71)
    factory = PacketFactory()
    flushed = queue_of(0, 3)
    other = queue_of(0, 6)
    env.egress.set_mode("hold", [0])
    env.egress.set_mode("fast", [1])
    env.egress.release_delay = (1, 24)

    for round_index in range(3):
        plans = []
        for _ in range(12):
            plans += factory.packet(rng.randint(1, 2000), port=0, tc=3, src_port=2, pri=5)
        for _ in range(6):
            plans += factory.packet(rng.randint(1, 4000), port=0, tc=6, src_port=4, pri=1)
        for _ in range(20):
            plans += factory.packet(rng.randint(1, 9216), port=1, tc=rng.randrange(8),
                                    src_port=rng.randrange(8), pri=rng.randrange(8))
        env.ingress.send(plans)
        await env.wait_until(env.ingress.idle, 5_000, "packets sent")
        await env.cycles(200)

        # Scheduled packets are those the block no longer counts in the queue
        packets, _, _ = await env.apb.read_stats_queue(flushed)
        env.model.sync_pops(flushed, packets)
        scheduled = sum(1 for packet in env.model.pending[flushed] if packet.popped)
        waiting = len(env.model.pending[flushed])
        freed_early.queues.add(flushed)
        await start_flush(env, flushed)
        await wait_flush_done(env, flushed, 5_000)
        free_queue(env.model, flushed, keep=scheduled)
        freed_early.queues.discard(flushed)
        freed = waiting - len(env.model.pending[flushed])
        env.log.info("round %d: %d packets of queue %d scheduled before the flush, %d freed by it",
                     round_index, scheduled, flushed, freed)

        # Exact counts while the port is still frozen, then let it drain
        await env.quiet(drain=False, queues=[flushed, other], groups="touched")
        env.egress.set_mode("fast", [0])
        await env.quiet(queues="all", groups="all")
        env.egress.set_mode("hold", [0])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def flush_beside_line_rate_queue(dut):
    """A queue of 64-byte packets runs at line rate on port 0 while another queue of the
    port, paused and holding 100 jumbo packets, is flushed (DR-4)."""
    env = LtmEnv(dut, seed=72, max_cycles=150_000)
    freed_early = FreedEarly(env)
    await env.start_and_init()
    mode = Mode.M2X100G
    await env.bring_up(mode)
    line_queue = queue_of(0, 0)
    flushed = queue_of(0, 5)
    jumbos = 100
    env.egress.set_mode("line", [0, 1])
    env.egress.release_delay = (1, 16)

    # The queue to flush fills while its class is paused, so none of it is scheduled
    env.link.pause(0, 5, True, env.cycle)
    await env.cycles(8)
    factory = PacketFactory()
    for _ in range(jumbos):
        env.ingress.send(factory.packet(9216, port=0, tc=5, src_port=3, pri=2))
    await env.wait_until(env.ingress.idle, 10_000, "jumbo packets sent")
    await env.cycles(64)
    packets, _, _ = await env.apb.read_stats_queue(flushed)
    if packets != jumbos:
        raise ScoreboardError(f"paused queue {flushed} holds {packets} packets, expected {jumbos}")

    # 64-byte packets offered above line rate, and 1500-byte packets on port 1
    source = PacedSource(env, seed=72, factory=factory)
    source.add(0, 0, rate=0.45, cap=64, lengths=(64, 64), src_port=1, pri=0)
    source.add(1, 2, rate=0.2, cap=64, lengths=(1500, 1500), src_port=5, pri=3)
    env.ingress.source = source
    await env.cycles(2_000)

    line_packets = line_rate_bytes_per_cycle(mode) / (64 + FRAME_OVERHEAD_BYTES)
    port = env.egress.ports[0]

    async def window(cycles):
        start_cycle, start_cells = env.cycle, port.emitted
        await env.cycles(cycles)
        return (port.emitted - start_cells) / (env.cycle - start_cycle)

    before = await window(4_000)

    start_cycle, start_cells = env.cycle, port.emitted
    freed_early.queues.add(flushed)
    written = await start_flush(env, flushed)
    if await read_flush_done(env, flushed):
        raise ScoreboardError(f"FLUSH_DONE of queue {flushed} is 1 right after the flush of "
                              f"{jumbos} packets started")
    await wait_flush_done(env, flushed, 60_000)
    done = env.cycle
    during = (port.emitted - start_cells) / (done - start_cycle)
    free_queue(env.model, flushed)
    after = await window(4_000)

    env.log.info("queue %d of 64-byte packets: %.4f packets per cycle before the flush, %.4f "
                 "during it, %.4f after it (line rate %.4f)", line_queue, before, during, after,
                 line_packets)
    env.log.info("queue %d: %d cells of %d jumbo packets flushed in %d cycles (%.3f cells per cycle)",
                 flushed, jumbos * 36, jumbos, done - written, jumbos * 36 / (done - written))

    source.stopped = True
    env.link.pause(0, 5, False, env.cycle)
    await env.quiet(queues="all", groups="all")
    if before < RATE_KEPT * line_packets:
        raise ScoreboardError(f"queue {line_queue} ran at {before:.4f} packets per cycle before the "
                              f"flush, below line rate {line_packets:.4f}")
    if during < RATE_KEPT * before:
        raise ScoreboardError(f"queue {line_queue} fell from {before:.4f} to {during:.4f} packets per "
                              f"cycle while queue {flushed} was flushed")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def flush_in_live_traffic(dut):
    """Flushes of a queue while every port of 4x50G carries traffic: only packets already
    scheduled leave after the flush, the queue works again afterwards and nothing leaks."""
    env = LtmEnv(dut, seed=73, max_cycles=150_000)
    emits = EmitLog(env)
    freed_early = FreedEarly(env)
    await env.start_and_init()
    await env.bring_up(Mode.M4X50G)
    # The egress side drains slower than the offer, so every queue sits at its cap
    env.egress.set_mode("rate", rate=0.08, stall_prob=0.002, stall_cycles=(50, 300))
    env.egress.release_delay = (1, 32)
    source = PacedSource(env, seed=73)
    flows = {}
    for port in range(4):
        flows[port, 1] = source.add(port, 1, rate=0.06, cap=300, lengths=(1, 9216),
                                    src_port=port, pri=1)
        flows[port, 4] = source.add(port, 4, rate=0.04, cap=100, lengths=(1, 256),
                                    src_port=7 - port, pri=4)
    env.ingress.source = source
    await env.cycles(3_000)

    for port, tc in ((2, 1), (2, 4), (0, 1), (3, 4)):
        flushed = queue_of(port, tc)
        flows[port, tc].enabled = False
        model = env.model
        await env.wait_until(lambda: not (model.open is not None and model.open.packet is not None
                                          and model.open.packet.queue == flushed),
                             2_000, f"last packet of queue {flushed} received")
        await env.cycles(32)
        # Scheduled packets are no longer counted in Q_PACKETS; the port may make one more
        # pick in each of its slots between that read and the flush write
        waiting = len(env.model.pending[flushed])
        freed_early.queues.add(flushed)
        read_cycle = env.cycle
        unpopped = env.model.unpopped(flushed)
        packets = await env.apb.read_ok(regs.queue_stats(flushed)[0])
        written = await start_flush(env, flushed)
        slots = -(-(written - read_cycle) // ports_of_mode(Mode.M4X50G))
        scheduled = unpopped - packets
        await wait_flush_done(env, flushed, 20_000)
        await settle_queue(env, emits, flushed)
        late = emits.starts_after(flushed, written)
        free_queue(env.model, flushed)
        freed_early.queues.discard(flushed)
        freed = waiting - len(late)
        env.log.info("queue %d: %d packets waiting at the flush write, %d scheduled before it and "
                     "%d of them started after it, %d were freed by the flush", flushed, waiting,
                     scheduled, len(late), freed)
        if len(late) > scheduled + slots:
            raise ScoreboardError(f"queue {flushed}: {len(late)} packets started after the flush write "
                                  f"(cycles {[int(start - written) for start in late]} after it), "
                                  f"expected at most the {scheduled} scheduled when Q_PACKETS was "
                                  f"read and one for each of the {slots} slots until the write")
        flows[port, tc].enabled = True
        await env.cycles(1_500)
        if not emits.starts_after(flushed, env.cycle - 1_500):
            raise ScoreboardError(f"queue {flushed} sent nothing in 1,500 cycles after its flush")

    source.stopped = True
    await env.quiet(queues="all", groups="all")
    free = await env.apb.read_ok(regs.FREE_CELLS)
    env.log.info("after the flushes: %d cells free, %d held by the ingress side", free,
                 len(env.ingress.held))



@cocotb.test(timeout_time=2, timeout_unit="ms")
async def flush_meets_picks_and_appends(dut):
    """A queue of 2x100G picked in every slot of its port, with packets still arriving, is
    flushed eight times, each write 0 to 7 cycles after the queue is seen backlogged, so the
    writes fall on both phases of the port's two-cycle slot pattern.
    Only packets picked by the write's access cycle leave, at most the port's committed-cell
    limit of one-cell packets; packets appended while the flush is pending are removed too,
    and FLUSH_DONE returns to 1 once the arrivals stop."""
    env = LtmEnv(dut, seed=74, max_cycles=150_000)
    emits = EmitLog(env)
    freed_early = FreedEarly(env)
    await env.start_and_init()
    mode = Mode.M2X100G
    await env.bring_up(mode)
    hooks = CycleHooks(env)
    direct = DirectApb(env, hooks)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    flushed = queue_of(0, 2)
    commit_limit = 4
    source = PacedSource(env, seed=74)
    flow = source.add(0, 2, rate=0.7, cap=48, lengths=(1, 256), src_port=3, pri=2)
    source.add(1, 6, rate=0.2, cap=64, lengths=(64, 3000), src_port=5, pri=0)
    env.ingress.source = source
    await env.cycles(1_500)
    problems = []
    figures = []

    for offset in range(8):
        await env.wait_until(lambda: env.model.unpopped(flushed) > 8, 2_000, f"queue {flushed} backlogged")
        await env.cycles(offset)
        freed_early.queues.add(flushed)
        direct.start(regs.QUEUE_FLUSH, flushed)
        await env.wait_until(lambda: direct.result is not None, 32, "flush write")
        access = direct.result["end"] - 1
        waiting = len(env.model.pending[flushed])
        known = {id(packet) for packet in env.model.pending[flushed]}
        admitted = set()
        await env.cycles(4)
        pending_read = await read_flush_done(env, flushed)

        # Arrivals go on while the flush is pending
        for _ in range(300):
            await env.cycles(1)
            admitted |= {id(packet) for packet in env.model.pending[flushed]} - known
        flow.enabled = False
        model = env.model
        await env.wait_until(lambda: not (model.open is not None and model.open.packet is not None
                                          and model.open.packet.queue == flushed),
                             2_000, f"last packet of queue {flushed} received")
        appended = len(admitted)
        await wait_flush_done(env, flushed, 20_000)
        await settle_queue(env, emits, flushed, quiet_cycles=400)
        late = emits.starts_after(flushed, access)
        free_queue(env.model, flushed)
        freed_early.queues.discard(flushed)
        figures.append(f"offset {offset}: {waiting} waiting, {appended} appended while pending, "
                       f"{len(late)} left after the write "
                       f"({[int(start - access) for start in late]} cycles after it)")
        if pending_read:
            problems.append(f"offset {offset}: FLUSH_DONE of queue {flushed} read 1 while the flush was pending")
        if len(late) > min(commit_limit, waiting):
            problems.append(f"offset {offset}: {len(late)} packets of queue {flushed} started after the flush "
                            f"write, {[int(start - access) for start in late]} cycles after its access cycle; "
                            f"at most the {commit_limit} one-cell packets picked by then may leave")
        if not appended:
            problems.append(f"offset {offset}: no packet arrived while the flush was pending")
        flow.enabled = True
        await env.cycles(600)
        if not emits.starts_after(flushed, env.cycle - 600):
            problems.append(f"offset {offset}: queue {flushed} sent nothing in 600 cycles after its flush")

    source.stopped = True
    await env.quiet(queues="all", groups="all")
    env.log.info("flushes of queue %d against its picks: %s", flushed, "; ".join(figures))
    if problems:
        raise ScoreboardError("\n  ".join(problems))
