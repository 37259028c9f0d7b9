"""Two packets of one cycle to one port draw their ECN marks from two LFSR values."""
import cocotb

from ltm_env import regs
from ltm_env.ecn_draws import fit_two_lane_offsets
from ltm_env.env import LtmEnv
from ltm_env.model import ECN_MARK
from ltm_env.params import MODE_4X100G, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import hold_classes
from ltm_env.traffic import PacketFactory, delayed
from ltm_env.two_lane import bring_up, check_sums, quiet

PORT = 3
TC = 2
QUEUE = queue_of(PORT, TC)
# Every count from one cell up marks at one half
PMAX = 32768
PREFILL = 40
PAIRS = 600


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def pair_draws(dut):
    """Port 3's class is paused while pairs of ECN-capable packets, one per lane, reach its
    queue in one cycle at a marking probability of one half. Each mark read on egr_ce
    must match port 3's LFSR at one offset for all packets, lane 0 on the first value of
    its cycle and lane 1 on the second, and the two packets of a pair must disagree about
    as often as they agree."""
    env = LtmEnv(dut, seed=141, max_cycles=200_000)
    admission = await bring_up(env, MODE_4X100G, hold=[PORT])
    await admission.apply([(regs.ecn_kmin(QUEUE), 0), (regs.ecn_kmax(QUEUE), env.num_cells),
                           (regs.ecn_pmax(QUEUE), PMAX), (regs.ecn_slope(QUEUE), 0xFFFF),
                           (regs.ecn_ctrl(QUEUE), regs.ECN_CTRL_ENABLE)])
    factory = PacketFactory()
    for index in range(PREFILL):
        env.ingress.send(factory.packet(64, port=PORT, tc=TC, src_port=2 * (index % 4)))
    await env.wait_until(env.ingress.idle, 400, "prefill sent")
    await env.cycles(16)

    start = env.cycle + 4
    pairs = []
    for index in range(PAIRS):
        cycle = start + 3 * index
        lane0 = delayed(factory.packet(64, port=PORT, tc=TC, src_port=0, ect=1), cycle)
        lane1 = delayed(factory.packet(64, port=PORT, tc=TC, src_port=1, ect=1), cycle)
        pairs.append((lane0[0].serial, lane1[0].serial))
        env.ingress.send(lane0 + lane1)
    await env.wait_until(env.ingress.idle, 3 * PAIRS + 200, "pairs sent")
    packets = {packet.serial: packet for packet in env.model.packets.values()}

    # Sums with the queue full and nothing moving
    await env.wait_until(lambda: not env.egress.releases, 200, "releases returned")
    await env.cycles(32)
    await check_sums(env)

    hold_classes(env, [PORT], on=False)
    await quiet(env, admission, limit=60_000)

    release = env.reset_release_cycle
    outcomes = []
    agree = 0
    apart = 0
    for first, second in pairs:
        one, two = packets.get(first), packets.get(second)
        if one is None or two is None or one.ce is None or two.ce is None:
            raise ScoreboardError(f"pair {first}, {second}: a packet's mark was never read")
        if one.first_cycle != two.first_cycle:
            apart += 1
            continue
        for packet in (one, two):
            outcomes.append((packet.first_cycle - release, PORT, packet.lane, packet.probability,
                             bool(packet.ce)))
        agree += int(one.ce == two.ce)
    together = len(pairs) - apart
    fits = fit_two_lane_offsets(outcomes)
    marks = env.model.events[ECN_MARK]
    env.log.info("ECN pairs: %d pairs in one cycle, %d a cycle apart, %d agree, %d marks, step "
                 "offsets that fit: %s", together, apart, agree, marks, fits)
    problems = []
    if together < PAIRS * 9 // 10:
        problems.append(f"only {together} of {PAIRS} pairs were accepted in one cycle")
    if any(packets[serial].probability != PMAX for pair in pairs for serial in pair):
        problems.append("a pair packet saw a probability other than one half")
    # Independent draws at one half agree in half of the pairs, within four sigmas
    sigma = (together * 0.25) ** 0.5
    if abs(agree - together / 2) > 4 * sigma:
        problems.append(f"{agree} of {together} pairs agree, expected {together / 2:.0f} +/- {4 * sigma:.0f}")
    if len(fits) != 1:
        problems.append(f"{len(fits)} LFSR offsets explain the marks, expected exactly one: {fits}")
    if problems:
        raise ScoreboardError("ECN pairs: " + "; ".join(problems))
