"""Threshold rewrites, pool exhaustion with headroom in use and the commit rules."""
import copy

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks, DirectApb
from ltm_env.model import LOSSLESS_DROP
from ltm_env.params import MAX_PKT_BYTES, Event, Mode, group_of
from ltm_env.pfc import PfcMonitor
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import bring_up, fail_if, first_beat, hold_classes
from ltm_env.traffic import PacketFactory

# Bound of the interface document for a change without an arrival
XON_CYCLES = 72
# Decisions of packets accepted from this many cycles before a commit's access cycle up to
# three after it may use either set
COMMIT_BEFORE = 4
COMMIT_AFTER = 4





@cocotb.test(timeout_time=10, timeout_unit="ms")
async def rewrite_above_new_xoff_level(dut):
    """Thresholds rewritten while a group sits above its new XOFF level: the commit alone
    puts it into XOFF within 72 cycles, with no arrival."""
    env = LtmEnv(dut, seed=207)
    admission = await bring_up(env, Mode.M2X100G, hold=[0])
    hooks = CycleHooks(env)
    direct = DirectApb(env, hooks)
    monitor = PfcMonitor(env)
    src_port, pri = 1, 6
    group = group_of(src_port, pri)
    factory = PacketFactory()
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.INGRESS_POOL, 1000),
                           (regs.g_alpha(group), 7), (regs.g_xon_hyst(group), 10)])
    for _ in range(5):
        env.ingress.send(factory.packet(10 * 256, port=0, tc=6, src_port=src_port, pri=pri))
    await admission.quiet(drain=False, queues="all", groups=[group])
    if monitor.xoff:
        raise ScoreboardError(f"pfc_xoff 0x{monitor.xoff:x} before the rewrite, group holds 50 of limit 950")
    await admission.write(regs.g_alpha(group), 2)
    await env.cycles(4)
    direct.start(regs.COMMIT, 1)
    await env.wait_until(lambda: direct.result is not None, 32, "commit")
    access = direct.result["end"] - 1
    admission.model.commit()
    monitor.commit_seen(access)
    rise = await monitor.wait_level(group, 1, access, XON_CYCLES + 8, "XOFF after the commit")
    env.log.info("XOFF %s cycles after the commit's access cycle (limit now %d, shared 50)",
                 None if rise is None else rise - access, env.model.group_limit(group))
    if rise is None or rise - access > XON_CYCLES:
        raise ScoreboardError(f"group {group} with 50 shared cells and a new limit of "
                              f"{env.model.group_limit(group)} not in XOFF within {XON_CYCLES} cycles of "
                              f"the commit")
    hold_classes(env, [0], on=False)
    await admission.quiet(queues="all", groups="all")
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def pointer_exhaustion_with_headroom(dut):
    """Every pointer in use while a lossless group holds headroom: alloc_valid goes low, no
    lossless packet is dropped, and traffic recovers once the held ports drain."""
    env = LtmEnv(dut, seed=208, max_cycles=200_000)
    admission = await bring_up(env, Mode.M2X100G, hold=[0, 1])
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    src_port, pri = 3, 3
    group = group_of(src_port, pri)
    # The reset pool keeps the partition, so we over-commit it to let the buffer run dry
    await admission.apply([(regs.lossless(src_port), 1 << pri), (regs.g_alpha(group), 0),
                           (regs.g_headroom(group), 400), (regs.INGRESS_POOL, env.num_cells)])
    for _ in range(5):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=0, tc=3, src_port=src_port, pri=pri))
    await admission.quiet(drain=False, queues="all", groups=[group])
    if env.model.group_counts(group)[2] == 0:
        raise ScoreboardError(f"setup: no headroom in use, group counts {env.model.group_counts(group)}")

    # Lossy traffic from groups without a limit takes every remaining cell
    env.ingress.stats.clear()
    jumbos = env.num_cells // 36 + 4
    for index in range(jumbos):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=1, tc=index % 8, src_port=index % 3, pri=0))
        if index % 100 == 99:
            env.ingress.send(factory.packet(MAX_PKT_BYTES, port=0, tc=3, src_port=src_port, pri=pri))
    await env.wait_until(lambda: env.ingress.stats.alloc_idle > 200, 40_000, "pointer exhaustion")
    env.model.set_status("POOL_EXHAUSTED")
    status = await env.apb.read_ok(regs.STATUS)
    if not status & regs.STATUS_POOL_EMPTY:
        raise ScoreboardError(f"STATUS 0x{status:x} while alloc_valid stays low")
    env.log.info("pool exhausted at cycle %d with group counts %s", env.cycle, env.model.group_counts(group))
    hold_classes(env, [0, 1], on=False)
    await admission.quiet(queues="all", groups="all", limit=100_000)
    dropped = await admission.counter(regs.CNT_LOSSLESS_DROP)
    if dropped or env.model.events[LOSSLESS_DROP]:
        raise ScoreboardError(f"{dropped} lossless drops counted around pointer exhaustion")
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def alpha_changed_with_pool_full(dut):
    """With the ingress shared pool full, alpha codes are rewritten: decisions follow the
    new codes and a lossless group with shared cells goes to XOFF without an arrival. Then
    headroom and both pools are set below their use."""
    env = LtmEnv(dut, seed=209)
    admission = await bring_up(env, Mode.M2X100G, hold=[0, 1])
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    lossless_group, lossy_group = group_of(1, 1), group_of(2, 2)
    await admission.apply([(regs.INGRESS_POOL, 280), (regs.lossless(1), 1 << 1),
                           (regs.g_headroom(lossless_group), 72)])
    env.ingress.send(factory.packet(20 * 256, port=0, tc=1, src_port=1, pri=1))
    for _ in range(8):
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=1, tc=0, src_port=0, pri=0))
    env.ingress.send(factory.packet(8 * 256, port=1, tc=0, src_port=0, pri=0))
    await admission.quiet(drain=False, queues="all", groups="all")
    if env.model.pool_free()[1] != 0 or monitor.xoff:
        raise ScoreboardError(f"setup: {env.model.pool_free()[1]} cells free, pfc_xoff 0x{monitor.xoff:x}")

    await admission.apply([(regs.g_alpha(lossless_group), 10), (regs.g_alpha(lossy_group), 10)])
    commit = env.cycle
    monitor.commit_seen(commit)
    rise = await monitor.wait_level(lossless_group, 1, commit - 4, XON_CYCLES + 8, "XOFF after alpha")
    if rise is None or rise - commit > XON_CYCLES:
        raise ScoreboardError(f"group {lossless_group} with 20 shared cells and a limit of 0 not in XOFF "
                              f"within {XON_CYCLES} cycles of the commit")
    env.ingress.send(factory.packet(256, port=1, tc=2, src_port=2, pri=2))
    env.ingress.send(factory.packet(2 * 256, port=0, tc=1, src_port=1, pri=1))
    await admission.quiet(drain=False, queues="all", groups="all")

    # Headroom lowered below its use drops the next lossless packet
    await admission.apply([(regs.g_headroom(lossless_group), 1)])
    env.ingress.send(factory.packet(256, port=0, tc=1, src_port=1, pri=1))
    await admission.quiet(drain=False, queues="all", groups="all")
    if env.model.events[LOSSLESS_DROP] != 1:
        raise ScoreboardError(f"model: {env.model.events[LOSSLESS_DROP]} lossless drops with headroom 2 of 1 used")

    # Pools set below their use leave a free count of zero, not a wrapped one (SR-6)
    await admission.apply([(regs.INGRESS_POOL, 100), (regs.g_alpha(lossy_group), regs.ALPHA_NO_LIMIT),
                           (regs.g_headroom(lossless_group), 72)])
    env.ingress.send(factory.packet(256, port=1, tc=2, src_port=2, pri=2))
    await admission.apply([(regs.INGRESS_POOL, 400), (regs.EGRESS_POOL, 100)])
    env.ingress.send(factory.packet(256, port=1, tc=2, src_port=2, pri=2))
    await admission.quiet(drain=False, queues="all", groups="all")
    if env.model.events[Event.THRESHOLD] != 4:
        raise ScoreboardError(f"model: {env.model.events[Event.THRESHOLD]} threshold drops, expected 4")
    await admission.apply([(regs.EGRESS_POOL, env.num_cells), (regs.g_alpha(lossy_group), 7)])
    env.ingress.send(factory.packet(50 * 256 // 2, port=1, tc=2, src_port=2, pri=2))
    await admission.quiet(drain=False, queues="all", groups="all")
    hold_classes(env, [0, 1], on=False)
    await admission.quiet(queues="all", groups="all", limit=40_000)
    fail_if(monitor.problems, "pfc_send and pfc_quanta")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def commit_rules(dut):
    """Shadow read-back and refused writes, a decision made on one set whole, and packets
    accepted four or more cycles after the commit decided with the new set."""
    env = LtmEnv(dut, seed=210)
    admission = await bring_up(env, Mode.M2X100G, hold=[0, 1])
    hooks = CycleHooks(env)
    direct = DirectApb(env, hooks)
    monitor = PfcMonitor(env)
    factory = PacketFactory()
    apb = env.apb
    problems = []

    # Shadow read-back while the live set keeps deciding
    await admission.write(regs.EGRESS_POOL, 0)
    await admission.write(regs.lossless(3), 0x0F)
    await admission.write(regs.lossless(3), 0x1F, refused=True)
    await admission.write(regs.lossless(3), 0xF0F, refused=False)
    await admission.write(regs.q_alpha(9), 11, refused=True)
    await admission.write(regs.g_headroom(9), env.num_cells + 1, refused=True)
    await admission.write(regs.pfc_refresh(1), 0, refused=True)
    for addr, expected in [(regs.EGRESS_POOL, 0), (regs.lossless(3), 0x0F), (regs.q_alpha(9), 15),
                           (regs.g_headroom(9), 0), (regs.pfc_refresh(1), 65536)]:
        value = await apb.read_ok(addr)
        if value != expected:
            problems.append(f"shadow read-back of 0x{addr:04x}: 0x{value:x}, expected 0x{expected:x}")
    env.ingress.send(factory.packet(256, port=0, tc=0))
    await admission.quiet(drain=False, queues="all", groups="all")
    if env.model.events[Event.ADMIT] != 1:
        problems.append("model: a packet was not admitted with the live pool untouched")
    data, error = await apb.read(regs.COMMIT)
    if data or error:
        problems.append(f"COMMIT read: 0x{data:x} pslverr {error}, expected 0 without error")
    await apb.write_ok(regs.COMMIT, 0x2)
    env.ingress.send(factory.packet(256, port=0, tc=0))
    await admission.quiet(drain=False, queues="all", groups="all")
    await admission.commit()
    env.ingress.send(factory.packet(256, port=0, tc=0))
    await admission.quiet(drain=False, queues="all", groups="all")
    if env.model.events[Event.THRESHOLD] != 1:
        problems.append("model: the committed empty pool did not drop")

    # Old and new sets each admit a packet to a fresh queue and group; a mixture drops
    settings_old = [(regs.EGRESS_POOL, 1000), (regs.INGRESS_POOL, 1000)]
    settings_new = [(regs.EGRESS_POOL, 100), (regs.INGRESS_POOL, 100)]
    for queue in range(16):
        settings_old.append((regs.q_alpha(queue), 0))
        settings_new.append((regs.q_alpha(queue), 10))
    for group in range(64):
        settings_old.append((regs.g_alpha(group), 0))
        settings_new.append((regs.g_alpha(group), 10))
    await admission.apply(settings_old)
    for addr, value in settings_new:
        await admission.write(addr, value)
    await window_trial(env, admission, direct, factory, 32, "one set whole")
    hold_classes(env, [0, 1], on=False)
    await admission.quiet(queues="all", groups="all")
    hold_classes(env, [0, 1], on=True)
    await env.cycles(8)

    # The new set drops every packet: those four or more cycles after the access cycle must go
    await admission.apply(settings_old)
    await admission.write(regs.EGRESS_POOL, 0)
    before = env.model.events[Event.THRESHOLD]
    window = await window_trial(env, admission, direct, factory, 32, "new set from four cycles")
    hold_classes(env, [0, 1], on=False)
    await admission.quiet(queues="all", groups="all")
    late = env.model.events[Event.THRESHOLD] - before
    env.log.info("commit window: first beats at %s cycles from the access cycle, %d dropped", window, late)
    needed = sum(1 for offset in window if offset >= COMMIT_AFTER)
    if late < needed:
        problems.append(f"{late} packets dropped after the commit, at least {needed} were accepted four or more "
                        f"cycles after it")
    fail_if(problems + monitor.problems, "commit rules")


async def window_trial(env, admission, direct, factory, count, label):
    """Single-cell packets one per cycle to distinct queues and groups around a commit
    issued in the middle. Decisions of packets accepted near the access cycle may use either
    set; the model leaves those to the ports. Returns the accept cycles minus the access cycle."""
    model = env.model
    old_config = copy.deepcopy(model.config)
    decide = model.admission
    state = {"access": None, "committed": False}
    accepted = {}

    def windowed(beat, queue):
        access = state["access"]
        cycle = env.cycle
        if access is None or cycle < access - COMMIT_BEFORE:
            return decide(beat, queue)
        if not state["committed"]:
            model.commit()
            state["committed"] = True
        new = decide(beat, queue)
        if cycle >= access + COMMIT_AFTER:
            return new
        live = model.config
        model.config = old_config
        old = decide(beat, queue)
        model.config = live
        if old.decision == new.decision:
            return new
        admitted, other = (new, old) if new.decision == Event.ADMIT else (old, new)
        admitted.maybe_drop = other.decision
        return admitted

    model.admission = windowed
    plans = []
    for index in range(count):
        plans += factory.packet(256, port=index % 2, tc=(index // 2) % 8, src_port=index % 8,
                                pri=(index // 8) % 8)
    first = plans[0].serial
    start = env.cycle + 8
    for index, plan in enumerate(plans):
        plan.not_before = start + index
    planned = start + count // 2 - 2
    state["access"] = planned + 1

    def launch(cycle):
        if cycle >= planned:
            direct.start(regs.COMMIT, 1, cycle=cycle)
            return True
        return False

    direct.hooks.drivers.append(launch)
    env.ingress.send(plans)
    await env.wait_until(lambda: direct.result is not None and env.ingress.idle(), 200, "burst and commit")
    if direct.result["end"] - 1 != state["access"] or direct.result["error"]:
        raise ScoreboardError(f"commit write {direct.result}, planned access cycle {state['access']}")
    await env.cycles(16)
    model.admission = decide
    if not state["committed"]:
        model.commit()
    access = state["access"]
    env.log.info("%s: commit access cycle %d", label, access)
    return [first_beat(env, serial) - access for serial in range(first, first + count)]
