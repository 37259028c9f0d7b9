"""Enqueue and pop of one queue in the same cycle, for queues of zero, one and two packets.

The port runs with a credit depth of one and its egress FIFO full, so the scheduler stops
once the port's committed work is at its limit. Returning the one credit in cycle T lets
the port emit and the scheduler pop again. The new packet's last beat is swept across
cycles around T, so one of the offsets lands on the pop of the same queue.
"""
import cocotb

from ltm_env.env import LtmEnv
from ltm_env.params import Mode
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory, delayed

PORT = 0
TC = 3
QUEUE = PORT * 8 + TC
OFFSETS = range(-4, 16)
LEAD_CYCLES = 12


async def queue_packets(env):
    packets = (await env.apb.read_stats_queue(QUEUE))[0]
    return packets


async def settle(env, factory, count):
    for _ in range(count):
        env.ingress.send(factory.packet(64, port=PORT, tc=TC, src_port=2, pri=5))
    await env.wait_until(env.ingress.idle, 2_000, "fill packets sent")
    await env.cycles(40)


async def drain_all(env):
    env.egress.set_mode("fast", [PORT])
    await env.quiet(queues=[QUEUE], groups="touched")
    env.egress.set_mode("manual", [PORT])


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def same_cycle_enqueue_and_pop(dut):
    env = LtmEnv(dut, seed=41, max_cycles=200_000)
    await env.start_and_init()
    await env.bring_up(Mode.M2X100G)
    await env.set_credit_depth(PORT, 1)
    env.egress.set_mode("manual", [PORT])
    env.egress.release_delay = (1, 4)
    env.scoreboard.keep_logs = True
    factory = PacketFactory()

    # Single-cell packets the egress FIFO and the committed work take before the queue holds one
    fill = 0
    while True:
        await settle(env, factory, 1)
        fill += 1
        if await queue_packets(env):
            break
        if fill > 64:
            raise ScoreboardError("queue holds no packet after 64 packets to a port without credit")
    fill -= 1
    env.log.info("a port without credit takes %d single-cell packets before its queue fills", fill)
    await drain_all(env)

    for backlog in (0, 1, 2):
        delays = set()
        for offset in OFFSETS:
            cells = 1 if offset % 2 else 3
            await settle(env, factory, fill + backlog)
            held = await queue_packets(env)
            if held != backlog:
                raise ScoreboardError(f"queue {QUEUE} holds {held} packets after {fill + backlog} "
                                      f"packets, expected {backlog}")
            credit_cycle = env.cycle + LEAD_CYCLES
            env.egress.drain_at(PORT, credit_cycle)
            last_beat = credit_cycle + offset
            env.ingress.send(delayed(factory.packet(cells * 256 - 10, port=PORT, tc=TC, src_port=2, pri=5),
                                     last_beat - (cells - 1)))
            await env.wait_until(env.ingress.idle, 200, "new packet sent")
            seen = env.ingress.last_beat_cycle[factory.serial]
            if seen != last_beat:
                raise ScoreboardError(f"last beat accepted in cycle {seen}, planned {last_beat}")
            await env.cycles(60)
            await drain_all(env)
            after_credit = [cycle for cycle, *_ in env.scoreboard.emit_log if cycle > credit_cycle]
            delays.add(int(min(after_credit) - credit_cycle))
            env.scoreboard.emit_log.clear()
        env.log.info("backlog %d: last beat swept from %d to %d cycles after the credit, which "
                     "let the next cell out %s cycles after it", backlog, OFFSETS[0], OFFSETS[-1],
                     sorted(delays))
