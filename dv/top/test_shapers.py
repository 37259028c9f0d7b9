"""Queue and port token buckets at 10 Mb/s, 1 Gb/s, 10 Gb/s and line rate, refill by commit, and
shaped queues beside unshaped ones."""
import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.params import MAX_PKT_BYTES, NUM_CLASSES, Mode, cells_of_len, ports_of_mode, queue_of
from ltm_env.sched_model import (CLOCK_HZ, COMMIT_LIMIT, RATE_SHIFT, QueueBytes, SchedSettings, packet_spacing,
                                 port_line_bps, rate_bits_per_second, rate_code, shaped_bytes)
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource

# Cycles a shaped pick may trail the cycle its bucket turns non-negative: the port's slot, the
# committed cells and another packet ahead in its FIFO, the pick-to-cell pipeline, and 64 cycles
# for the bucket's own update
CELLS_AHEAD = 6
PICK_TO_CELL = 8
BUCKET_UPDATE = 64
SLOTS_USED = 0.98
# Picks a shaped queue may get in the slots before its last pop's length is charged
OVERRUN_PACKETS = {Mode.M2X100G: 2, Mode.M4X50G: 1, Mode.M8X25G: 0}


def start_jitter(mode):
    ports = ports_of_mode(mode)
    return ports * (COMMIT_LIMIT[Mode(mode)] + CELLS_AHEAD + 1) + PICK_TO_CELL + BUCKET_UPDATE


def check_bucket(name, starts, start, rate, burst, mode, horizon, settle):
    """The document's bound at every packet start within the horizon: a shaped queue with a
    backlog sends BURST + RATE x T / 65536 bytes in T cycles, give or take one maximum packet,
    once its port has had the time to send that many cells. Then the rate measured over the
    packets after the settle cycles, which must match RATE within half a RATE unit plus the
    start jitter and the packets picked ahead of their charge, at each end of the span."""
    problems = []
    ports = ports_of_mode(mode)
    jitter = start_jitter(mode)
    scale = 1 << RATE_SHIFT
    sent = 0
    cells = 0
    early = []
    late = []
    steady = []
    gaps = []
    for cycle, length, _ in starts:
        if cycle > start + horizon:
            break
        earliest = start + (sent + length - burst - MAX_PKT_BYTES) * scale / rate
        latest = start + max((sent - burst + MAX_PKT_BYTES) * scale / rate, cells * ports) + jitter
        if cycle < earliest:
            early.append((cycle, sent))
        if cycle > latest:
            late.append((cycle, sent))
        if cycle >= start + settle:
            steady.append((cycle, sent))
            gaps.append(cycle - steady[-2][0] if len(steady) > 1 else None)
        sent += length
        cells += cells_of_len(length)
    if early:
        problems.append(f"{name}: {len(early)} packets started ahead of BURST + RATE x T plus one maximum "
                        f"packet, first at cycle {early[0][0]} with {early[0][1]} bytes before it")
    if late:
        problems.append(f"{name}: {len(late)} packets started behind BURST + RATE x T less one maximum "
                        f"packet, first at cycle {late[0][0]} with {late[0][1]} bytes before it")
    figure = dict(name=name, rate=rate, sent=sent, expected=shaped_bytes(rate, burst, horizon), measured=None,
                  steady=len(steady))
    if len(steady) >= 3:
        (first, before), (last, upto) = steady[0], steady[-1]
        measured = (upto - before) * scale / (last - first)
        longest = max(length for _, length, _ in starts)
        ahead = OVERRUN_PACKETS[Mode(mode)] * longest * scale / rate
        tolerance = 0.5 / rate + 2 * (jitter + ahead) / (last - first)
        gaps = gaps[1:]
        figure.update(measured=measured, error=measured / rate - 1, tolerance=tolerance, span=last - first,
                      gaps=(min(gaps), max(gaps)))
        if abs(measured / rate - 1) > tolerance:
            problems.append(f"{name}: {measured:.1f} RATE units measured over {last - first} cycles, "
                            f"programmed {rate}, beyond {tolerance:.4%}")
    else:
        problems.append(f"{name}: only {len(steady)} packets after cycle {start + settle} to measure the rate")
    return problems, figure


def describe(figure):
    rate = figure["rate"]
    text = (f"{figure['name']}: RATE {rate} ({rate_bits_per_second(rate) / 1e9:.6g} Gb/s), {figure['sent']} "
            f"bytes in the horizon against {figure['expected']:.0f}")
    if figure["measured"] is not None:
        text += (f", {figure['steady']} packets over {figure['span']} cycles at {figure['error']:+.4%} of RATE "
                 f"(allowed {figure['tolerance']:.4%}), {figure['gaps'][0]} to {figure['gaps'][1]} cycles between "
                 f"starts")
    return text


async def paused_start(env, ports, settings, settle=200):
    """Every class of the ports paused until the ports are idle, the settings committed, and
    the pause ended; returns the first cycle in which the classes can be picked."""
    for port in ports:
        for tc in range(NUM_CLASSES):
            env.link.pause(port, tc, True, env.cycle)
    await env.cycles(settle)
    await env.wait_until(lambda: all(env.model.in_progress[port] is None for port in ports), 2_000,
                         "shaped ports idle")
    await settings.commit()
    await env.cycles(settle)
    release = env.cycle + 2
    for port in ports:
        for tc in range(NUM_CLASSES):
            env.link.pause(port, tc, False, release)
    await env.cycles(4)
    return release + 1


async def unshape(env, settings, ports=(), queues=()):
    """Rates back to 0 through a commit, so that the backlog drains before a quiet point."""
    for port in ports:
        await settings.write(regs.p_shape_rate(port), 0)
    for queue in queues:
        await settings.write(regs.q_shape_rate(queue), 0)
    await settings.commit()


# Rates per test: name, RATE, BURST, packet lengths
def rates(mode):
    line = port_line_bps(mode)
    return [("10 Mb/s", rate_code(10e6), 64, (64, 64)),
            ("1 Gb/s", rate_code(1e9), 2_048, (64, 64)),
            ("10 Gb/s", rate_code(10e9), 18_432, (64, 1500)),
            (f"line rate {line / 1e9:.0f} Gb/s", rate_code(line), 18_432, (64, 1500))]


FAST_HORIZON = 9_000
FAST_SETTLE = 3_000
SLOW_PACKETS = 5


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def shaper_rates_8x25g(dut):
    """Ports 0 to 3 of 8x25G shaped by their port buckets, with two classes each, and one class
    of each of ports 4 to 7 shaped by its queue bucket, at 10 Mb/s, 1 Gb/s, 10 Gb/s and the
    line rate. The 10 Mb/s buckets are measured over the spacing of a few packets after the
    burst."""
    mode = Mode.M8X25G
    env = LtmEnv(dut, seed=321, max_cycles=140_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    table = rates(mode)
    shaped_tc = 3
    source = PacedSource(env, seed=321)
    flows = []
    for index, (name, rate, burst, lengths) in enumerate(table):
        queue_port = index + 4
        await settings.port_shaper(index, rate, burst)
        await settings.queue_shaper(queue_of(queue_port, shaped_tc), rate, burst)
        # The backlog holds more than the bucket lets out at once
        cap = 8 if index == 0 else 2 * burst // 64
        flows.append(source.add(index, 1, rate=0.05, cap=cap, lengths=lengths, src_port=index, pri=1))
        flows.append(source.add(index, 6, rate=0.05, cap=cap, lengths=lengths, src_port=index, pri=6))
        flows.append(source.add(queue_port, shaped_tc, rate=0.1, cap=cap, lengths=lengths, src_port=queue_port,
                                pri=shaped_tc))
    env.ingress.source = source
    start = await paused_start(env, list(range(ports_of_mode(mode))), settings)

    # The fast buckets first, then only the 10 Mb/s ones
    await env.cycles(FAST_HORIZON + 500)
    for flow in flows:
        if flow.port not in (0, 4):
            flow.enabled = False
    slow = table[0]
    spacing = packet_spacing(slow[1], slow[3][0])
    await env.cycles(int(start + (SLOW_PACKETS - 2) * spacing + 1_000 - env.cycle))

    problems = []
    figures = []
    for index, (name, rate, burst, lengths) in enumerate(table):
        if index:
            horizon, settle = FAST_HORIZON, FAST_SETTLE
        else:
            horizon, settle = int((SLOW_PACKETS - 2) * spacing) + 200, int(spacing / 2)
        port_starts = sorted(entry for tc in range(NUM_CLASSES)
                             for entry in counted.starts.get(queue_of(index, tc), []))
        found, figure = check_bucket(f"port {index} at {name}", port_starts, start, rate, burst, mode, horizon,
                                     settle)
        problems += found
        figures.append(describe(figure))
        queue = queue_of(index + 4, shaped_tc)
        found, figure = check_bucket(f"queue {queue} at {name}", counted.starts.get(queue, []), start, rate,
                                     burst, mode, horizon, settle)
        problems += found
        figures.append(describe(figure))
    slow_starts = {queue: [cycle - start for cycle, _, _ in counted.starts.get(queue, [])]
                   for queue in (queue_of(0, 1), queue_of(0, 6), queue_of(4, shaped_tc))}
    env.log.info("shapers in %s, first cycle %d, start jitter allowed %d cycles:\n  %s\n  10 Mb/s packet "
                 "starts per queue %s (spacing %.1f cycles by RATE, %.1f at exactly 10 Mb/s)", mode.name, start,
                 start_jitter(mode), "\n  ".join(figures), slow_starts, spacing,
                 slow[3][0] * 8 / 10e6 * CLOCK_HZ)
    source.stopped = True
    await unshape(env, settings, range(len(table)), [queue_of(index + 4, shaped_tc) for index in range(len(table))])
    await env.quiet(queues="all", groups="all")
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def shaper_line_rate_2x100g(dut):
    """A queue of port 0 and the whole of port 1 shaped to 100 Gb/s, on an egress side that
    drains a cell every slot."""
    mode = Mode.M2X100G
    env = LtmEnv(dut, seed=322, max_cycles=80_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    name, rate, burst, lengths = rates(mode)[3]
    await settings.queue_shaper(queue_of(0, 2), rate, burst)
    await settings.port_shaper(1, rate, burst)
    source = PacedSource(env, seed=322)
    source.add(0, 2, rate=0.4, cap=64, lengths=lengths, src_port=0, pri=2)
    source.add(1, 0, rate=0.2, cap=64, lengths=lengths, src_port=1, pri=0)
    source.add(1, 5, rate=0.2, cap=64, lengths=lengths, src_port=2, pri=5)
    env.ingress.source = source
    start = await paused_start(env, [0, 1], settings)
    await env.cycles(FAST_HORIZON + 500)
    source.stopped = True

    port_starts = sorted(entry for tc in range(NUM_CLASSES) for entry in counted.starts.get(queue_of(1, tc), []))
    problems, queue_figure = check_bucket(f"queue {queue_of(0, 2)} at {name}", counted.starts.get(queue_of(0, 2), []),
                                          start, rate, burst, mode, FAST_HORIZON, FAST_SETTLE)
    found, port_figure = check_bucket(f"port 1 at {name}", port_starts, start, rate, burst, mode, FAST_HORIZON,
                                      FAST_SETTLE)
    problems += found
    env.log.info("shapers in %s: %s; %s", mode.name, describe(queue_figure), describe(port_figure))
    await unshape(env, settings, [1], [queue_of(0, 2)])
    await env.quiet(queues="all", groups="all")
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def commit_applies_rate_and_refills(dut):
    """A queue shaped at 1 Gb/s runs its bucket dry. A new RATE written without a commit
    changes nothing, and the commit applies it and refills the bucket, so a burst of BURST
    bytes leaves at once."""
    mode = Mode.M2X100G
    env = LtmEnv(dut, seed=323, max_cycles=90_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    queue = queue_of(1, 2)
    old_rate = rate_code(1e9)
    new_rate = rate_code(10e9)
    burst = 18_432
    await settings.queue_shaper(queue, old_rate, burst)
    source = PacedSource(env, seed=323)
    source.add(1, 2, rate=0.6, cap=400, lengths=(64, 64), src_port=3, pri=2)
    env.ingress.source = source
    start = await paused_start(env, [1], settings)
    problems = []

    # Shadow write only: the old rate holds
    await env.cycles(3_000)
    await settings.write(regs.q_shape_rate(queue), new_rate)
    written = env.cycle
    await env.cycles(6_000)
    found, before = check_bucket(f"queue {queue} at 1 Gb/s, shadow RATE written at cycle {written}",
                                 counted.starts.get(queue, []), start, old_rate, burst, mode,
                                 env.cycle - start - 200, FAST_SETTLE)
    problems += found

    # Commit: a full bucket and the new rate from its cycle on
    committed = await settings.commit() + 1
    await env.cycles(FAST_HORIZON + 500)
    after_starts = [entry for entry in counted.starts.get(queue, []) if entry[0] > committed]
    found, after = check_bucket(f"queue {queue} after the commit at 10 Gb/s", after_starts, committed,
                                new_rate, burst, mode, FAST_HORIZON, FAST_SETTLE)
    problems += found
    quick = sum(length for cycle, length, _ in after_starts if cycle <= committed + 800)
    if quick < burst - MAX_PKT_BYTES:
        problems.append(f"queue {queue}: {quick} bytes in 800 cycles after the commit, expected a refilled "
                        f"bucket of {burst} bytes")
    source.stopped = True
    env.log.info("commit on queue %d: before it %s; after it %s; %d bytes in the first 800 cycles after it",
                 queue, describe(before), describe(after), quick)
    await unshape(env, settings, queues=[queue])
    await env.quiet(queues="all", groups="all")
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def shaped_queues_hold_back_nothing_else(dut):
    """Port 0 of 2x100G: strict class 7 shaped at 10 Gb/s and class 3 of weight 128 shaped at
    1 Gb/s, both backlogged beside an unshaped class 5 of weight 1. While their buckets are
    negative the shaped classes hold nothing back: the port uses every slot, the shaped
    classes keep to their rates and class 5 takes the rest."""
    mode = Mode.M2X100G
    env = LtmEnv(dut, seed=324, max_cycles=80_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    port = 0
    await env.start_and_init()
    await env.bring_up(mode)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    await settings.strict(port, 1 << 7)
    await env.set_weight(queue_of(port, 3), 128)
    shaped = {7: rate_code(10e9), 3: rate_code(1e9)}
    for tc, rate in shaped.items():
        await settings.queue_shaper(queue_of(port, tc), rate, 4_096)
    source = PacedSource(env, seed=324)
    for tc, rate, lengths in ((7, 0.1, (64, 1500)), (3, 0.1, (64, 64)), (5, 0.6, (64, 1500))):
        source.add(port, tc, rate=rate, cap=80, lengths=lengths, src_port=tc, pri=tc)
    env.ingress.source = source
    start = await paused_start(env, [port], settings)
    await env.cycles(2_000)

    window = 9_000
    before = counted.snapshot()
    cells = env.egress.ports[port].emitted
    first = env.cycle
    await env.cycles(window)
    delivered = counted.since(before)
    slots = (env.cycle - first) / ports_of_mode(mode)
    used = (env.egress.ports[port].emitted - cells) / slots
    source.stopped = True

    problems = []
    figures = []
    for tc, rate in shaped.items():
        found, figure = check_bucket(f"class {tc}", counted.starts.get(queue_of(port, tc), []), start,
                                     rate, 4_096, mode, env.cycle - start - 200, FAST_SETTLE)
        problems += found
        figures.append(describe(figure))
    total = sum(delivered[queue_of(port, tc)] for tc in (7, 3, 5))
    rest = delivered[queue_of(port, 5)] / total
    expected_rest = 1 - sum(rate / (1 << RATE_SHIFT) for rate in shaped.values()) * window / total
    if used < SLOTS_USED:
        problems.append(f"port {port} used {used:.4f} of its slots, expected at least {SLOTS_USED}")
    if abs(rest - expected_rest) > 0.02:
        problems.append(f"class 5 took {rest:.4f} of the port's bytes, expected {expected_rest:.4f}")
    env.log.info("shaped classes beside an unshaped one on port %d: %s; port slots used %.4f; class 5 "
                 "took %.4f of %d bytes (expected %.4f)", port, "; ".join(figures), used, rest, total,
                 expected_rest)
    await unshape(env, settings, queues=[queue_of(port, tc) for tc in shaped])
    await env.quiet(queues="all", groups="all")
    if problems:
        raise ScoreboardError("\n  ".join(problems))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def shapers_over_strict_and_guaranteed_4x50g(dut):
    """The shapers hold every tier back. Port 2 of 4x50G is shaped to 10 Gb/s and carries a
    strict class 7 and a DWRR class 1: the port keeps to its bucket, and the strict class takes
    all of it. Port 3 has a guaranteed class 2 shaped to 1 Gb/s, far below its guarantee,
    beside an unshaped DWRR class 5: class 2 keeps to its bucket and class 5 fills the port."""
    mode = Mode.M4X50G
    env = LtmEnv(dut, seed=325, max_cycles=80_000)
    counted = QueueBytes(env)
    settings = SchedSettings(env)
    await env.start_and_init()
    await env.bring_up(mode)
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
    source = PacedSource(env, seed=325)
    for port, tc, rate, lengths in ((2, 7, 0.1, (64, 1500)), (2, 1, 0.1, (64, 1500)), (3, 2, 0.05, (64, 64)),
                                    (3, 5, 0.4, (64, 1500))):
        source.add(port, tc, rate=rate, cap=120, lengths=lengths, src_port=port, pri=tc)
    env.ingress.source = source
    start = await paused_start(env, [2, 3], settings)
    await env.cycles(2_000)
    window = 8_000
    cells = env.egress.ports[3].emitted
    first = env.cycle
    before = counted.snapshot()
    await env.cycles(window)
    used = (env.egress.ports[3].emitted - cells) / ((env.cycle - first) / ports_of_mode(mode))
    delivered = counted.since(before)
    horizon = env.cycle - start - 200
    source.stopped = True

    problems = []
    port_starts = sorted(entry for tc in range(NUM_CLASSES) for entry in counted.starts.get(queue_of(2, tc), []))
    found, port_figure = check_bucket("port 2 at 10 Gb/s", port_starts, start, port_rate, burst, mode, horizon,
                                      FAST_SETTLE)
    problems += found
    found, queue_figure = check_bucket(f"guaranteed queue {queue_of(3, 2)} at 1 Gb/s",
                                       counted.starts.get(queue_of(3, 2), []), start, queue_rate, burst, mode,
                                       horizon, FAST_SETTLE)
    problems += found
    starved = len(counted.starts_between(queue_of(2, 1), start + 2_000, env.cycle))
    if starved:
        problems.append(f"DWRR class 1 of port 2 started {starved} packets beside the backlogged strict class 7")
    if used < SLOTS_USED:
        problems.append(f"port 3 used {used:.4f} of its slots, expected at least {SLOTS_USED}")
    env.log.info("shapers over the tiers in %s: %s; %s; class 1 of port 2 started %d packets; port 3 used %.4f "
                 "of its slots, class 5 took %d bytes and class 2 %d in %d cycles", mode.name, describe(port_figure),
                 describe(queue_figure), starved, used, delivered[queue_of(3, 5)], delivered[queue_of(3, 2)],
                 window)
    await unshape(env, settings, [2], [queue_of(3, 2)])
    await env.quiet(queues="all", groups="all")
    if problems:
        raise ScoreboardError("\n  ".join(problems))
