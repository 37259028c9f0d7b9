"""Queue and port shapers, and pause, holding back backlogged queues in both halves of the two-lane build."""
import cocotb

from ltm_env.env import LtmEnv
from ltm_env.params import MODE_4X100G, NUM_CLASSES, Mode, mode_name, queue_of
from ltm_env.sched_model import QueueBytes, SchedSettings, rate_code
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.traffic import PacketFactory
from test_shapers import FAST_SETTLE, SLOTS_USED, check_bucket, describe, paused_start, unshape

# Breakout codes keep their values: 2 is 8x50G in the two-lane build. Each half runs the
# one-lane 4x50G calendar over its own four ports, so a port's bucket bound is that of 4x50G.
MODE_8X50G = Mode(2)
HALF_MODE = Mode.M4X50G
SLOT_PERIOD = 4
WINDOW = 8_000


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def shapers_in_both_halves_8x50g(dut):
    """8x50G: port 2 (half 0) is shaped to 10 Gb/s and carries a strict class 7 and a DWRR class
    1, so the port keeps to its bucket and the strict class takes all of it. Port 3 (half 1)
    has a guaranteed class 2 shaped to 1 Gb/s beside an unshaped DWRR class 5: class 2 keeps
    to its bucket and class 5 fills the port. Flows come from ingress ports of both lanes."""
    env = LtmEnv(dut, seed=671, max_cycles=80_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(MODE_8X50G)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    port_rate = rate_code(10e9)
    queue_rate = rate_code(1e9)
    burst = 4_096
    await settings.strict(2, 1 << 7)
    await settings.port_shaper(2, port_rate, burst)
    await settings.guarantee(queue_of(3, 2), 200_000)
    await settings.period(3, 4_000)
    await settings.queue_shaper(queue_of(3, 2), queue_rate, burst)
    source = PacedSource(env, seed=671)
    for port, tc, rate, lengths, src_port in ((2, 7, 0.1, (64, 1500), 4), (2, 1, 0.1, (64, 1500), 5),
                                              (3, 2, 0.05, (64, 64), 6), (3, 5, 0.4, (64, 1500), 7)):
        source.add(port, tc, rate=rate, cap=120, lengths=lengths, src_port=src_port, pri=tc)
    env.ingress.source = source
    start = await paused_start(env, [2, 3], settings)
    await env.cycles(2_000)
    cells = env.egress.ports[3].emitted
    first = env.cycle
    before = counted.snapshot()
    await env.cycles(WINDOW)
    used = (env.egress.ports[3].emitted - cells) / ((env.cycle - first) / SLOT_PERIOD)
    delivered = counted.since(before)
    horizon = env.cycle - start - 200
    source.stopped = True

    problems = []
    port_starts = sorted(entry for tc in range(NUM_CLASSES) for entry in counted.starts.get(queue_of(2, tc), []))
    found, port_figure = check_bucket("port 2 at 10 Gb/s", port_starts, start, port_rate, burst, HALF_MODE, horizon,
                                      FAST_SETTLE)
    problems += found
    found, queue_figure = check_bucket(f"guaranteed queue {queue_of(3, 2)} at 1 Gb/s",
                                       counted.starts.get(queue_of(3, 2), []), start, queue_rate, burst, HALF_MODE,
                                       horizon, FAST_SETTLE)
    problems += found
    starved = len(counted.starts_between(queue_of(2, 1), start + 2_000, env.cycle))
    if starved:
        problems.append(f"DWRR class 1 of port 2 started {starved} packets beside the backlogged strict class 7")
    if used < SLOTS_USED:
        problems.append(f"port 3 used {used:.4f} of its slots, expected at least {SLOTS_USED}")
    env.log.info("shapers in both halves of 8x50G: %s; %s; class 1 of port 2 started %d packets; port 3 used "
                 "%.4f of its slots, class 5 took %d bytes and class 2 %d in %d cycles", describe(port_figure),
                 describe(queue_figure), starved, used, delivered[queue_of(3, 5)], delivered[queue_of(3, 2)],
                 WINDOW)
    await unshape(env, settings, [2], [queue_of(3, 2)])
    await env.quiet(queues="all", groups="all")
    if problems:
        raise ScoreboardError("\n  ".join(problems))


# Picks a paused class may still get: the pick limit of the mode (interface, Two-lane build)
PICK_LIMIT = {MODE_4X100G: 4, MODE_8X50G: 3}
PAUSED_PORT = 1
PAUSED_CLASS = 5
QUEUED_PACKETS = 40


async def pause_with_packets_queued(dut, mode, seed):
    """A strict class of port 1 (half 1) with a slow egress side builds up single-cell packets
    from both lanes, then the partner pauses it. No more packets start than the mode's pick
    limit, every packet leaves once the pause ends, and the quiet point checks the rest."""
    env = LtmEnv(dut, seed=seed, max_cycles=80_000)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    env.egress.set_mode("rate", [PAUSED_PORT], rate=0.2)
    await settings.strict(PAUSED_PORT, 1 << PAUSED_CLASS)
    await settings.commit()
    factory = PacketFactory()
    queue = queue_of(PAUSED_PORT, PAUSED_CLASS)
    for index in range(QUEUED_PACKETS):
        env.ingress.send(factory.packet(64, port=PAUSED_PORT, tc=PAUSED_CLASS, src_port=index % 2, pri=PAUSED_CLASS))
    await env.wait_until(lambda: len(env.model.pending[queue]) >= QUEUED_PACKETS // 2, 2_000, "packets queued")
    env.link.pause(PAUSED_PORT, PAUSED_CLASS, True, env.cycle)
    await env.cycles(400)
    started = env.scoreboard.starts_while_paused.get(queue, 0)
    waiting = len(env.model.pending[queue])
    env.log.info("%s: %d packets started while class %d of port %d was paused, %d still queued", mode_name(mode, 2),
                 started, PAUSED_CLASS, PAUSED_PORT, waiting)
    env.link.pause(PAUSED_PORT, PAUSED_CLASS, False, env.cycle)
    env.egress.set_mode("fast", [PAUSED_PORT])
    await env.quiet(queues="all", groups="all")
    problems = []
    if started > PICK_LIMIT[mode]:
        problems.append(f"{started} packets started while paused, the pick limit is {PICK_LIMIT[mode]}")
    if not waiting:
        problems.append("no packet was left queued under the pause, so the case was not reached")
    if problems:
        raise ScoreboardError(f"pause in {mode_name(mode, 2)}:\n  " + "\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_with_packets_queued_4x100g(dut):
    await pause_with_packets_queued(dut, MODE_4X100G, 672)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pause_with_packets_queued_8x50g(dut):
    await pause_with_packets_queued(dut, MODE_8X50G, 673)
