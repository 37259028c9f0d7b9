"""Port and register rules of the interface that the other modules leave unchecked."""
import random
from collections import deque

import cocotb

from ltm_env import regs
from ltm_env.dwrr import expected_shares
from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks, DirectApb, ReleaseLog
from ltm_env.maintenance import FreedEarly, free_queue, start_flush, wait_drained, wait_flush_done
from ltm_env.params import MIN_QUANTUM, NUM_PORTS, Mode, group_of, ports_of_mode, queue_of
from ltm_env.pins import read
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.traffic import PacketFactory

# A released address may be offered again from this many cycles after its release
REUSE_CYCLES = 4


def fail_on(problems, what):
    if problems:
        shown = problems[:12]
        more = f"\n  ... and {len(problems) - len(shown)} more" if len(problems) > len(shown) else ""
        raise ScoreboardError(f"{what}, {len(problems)} problems:\n  " + "\n  ".join(shown) + more)


class AllocWatch:
    """The offered address holds while alloc_valid is high and alloc_ready low, and a
    released address is not offered before REUSE_CYCLES cycles after its release. The
    watch starts after init_done, when alloc_valid is low only with the pool empty."""

    def __init__(self, env, hooks, releases):
        self.env = env
        self.releases = releases
        self.read_releases = 0
        self.released_at = {}
        self.previous = None
        self.stalls = 0
        self.withdrawn = 0
        self.reuse = []
        self.problems = []
        hooks.samplers.append(self.sample)

    def sample(self, cycle):
        env = self.env
        for released, cell, _ in self.releases.entries[self.read_releases:]:
            self.released_at[cell] = released
        self.read_releases = len(self.releases.entries)
        valid = read(env.dut.alloc_valid)
        ready = env.ingress.alloc_ready.value
        cell = read(env.dut.alloc_cell) if valid else None
        # No address to offer sets the sticky exhaustion bit
        if not valid:
            env.model.set_status("POOL_EXHAUSTED")

        if self.previous is not None and self.previous[0] and not self.previous[1]:
            self.stalls += 1
            if not valid:
                self.withdrawn += 1
            elif cell != self.previous[2]:
                self.problems.append(f"cycle {cycle}: alloc_cell changed from {self.previous[2]} to "
                                     f"{cell} while alloc_valid was high and alloc_ready low")
        if valid and cell in self.released_at:
            distance = cycle - self.released_at.pop(cell)
            self.reuse.append(distance)
            if distance < REUSE_CYCLES:
                self.problems.append(f"cycle {cycle}: cell {cell} offered {distance} cycles after its "
                                     f"release, expected {REUSE_CYCLES} or more")
        self.previous = (valid, ready, cell)
        return False


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def allocation_under_backpressure(dut):
    """Random alloc_ready with the pool full and then with only a few cells in
    circulation, so released addresses come straight back to the allocation port."""
    env = LtmEnv(dut, seed=121, max_cycles=80_000)
    hooks = CycleHooks(env)
    releases = ReleaseLog(env)
    await env.start_and_init()
    watch = AllocWatch(env, hooks, releases)
    await env.bring_up(Mode.M2X100G)
    rng = random.Random(121)
    factory = PacketFactory()
    ingress = env.ingress
    ingress.alloc_ready_prob = 0.35
    env.egress.set_mode("fast")

    def packets(low, high):
        while True:
            yield factory.packet(rng.randint(low, high), port=rng.randrange(2), tc=rng.randrange(8),
                                 src_port=rng.randrange(8), pri=rng.randrange(8))

    # Pool full
    env.egress.release_delay = (1, 12)
    ingress.source = packets(1, 2048)
    await env.cycles(4_000)
    ingress.source = None
    await env.quiet(queues="all", groups="all")
    full_stalls = watch.stalls

    # All but a few pointers parked on the ingress side, out of the agent's reach
    ingress.alloc_ready_prob = 1.0
    ingress.max_hold = env.num_cells - 10
    await env.wait_until(lambda: len(ingress.held) >= ingress.max_hold, env.num_cells + 512,
                         "pointers taken")
    parked = list(ingress.held)
    ingress.held = deque()
    ingress.max_hold = 4
    ingress.alloc_ready_prob = 0.5
    env.egress.release_delay = (0, 2)
    ingress.source = packets(1, 512)
    await env.cycles(5_000)
    ingress.source = None
    await env.quiet(queues="all", groups="all")
    ingress.held.extend(parked)

    env.log.info("alloc_valid high with alloc_ready low in %d cycles (%d with the pool full), "
                 "offer withdrawn after %d of them; %d released cells offered again, %d to %d cycles "
                 "after their release", watch.stalls, full_stalls, watch.withdrawn, len(watch.reuse),
                 min(watch.reuse, default=0), max(watch.reuse, default=0))
    problems = list(watch.problems)
    if watch.stalls < 100:
        problems.append(f"only {watch.stalls} cycles of allocation backpressure")
    if len(watch.reuse) < 100:
        problems.append(f"only {len(watch.reuse)} released cells offered again")
    fail_on(problems, "allocation port")


class PortEmits:
    """Cycle of every cell emitted, per port."""

    def __init__(self, env):
        self.cycles = [[] for _ in range(NUM_PORTS)]
        on_emit = env.scoreboard.on_emit

        def logged(cycle, port, cell, sop, eop, length, tc, ce, tag):
            result = on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)
            self.cycles[port].append(cycle)
            return result

        env.scoreboard.on_emit = logged


class CoincidentCredits:
    """Each cell emitted on the port has its credit returned depth - 1 slots later, which
    is a cycle in which the port emits again when it sends in every slot."""

    def __init__(self, env, port, depth, ports):
        self.env = env
        self.port = port
        self.delay = (depth - 1) * ports
        self.emissions = []
        self.coincident = 0
        scoreboard = env.scoreboard
        self.on_emit = scoreboard.on_emit
        scoreboard.on_emit = self.logged

    def logged(self, cycle, port, cell, sop, eop, length, tc, ce, tag):
        result = self.on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)
        if port == self.port:
            self.emissions.append(cycle)
            if (self.env.egress.credit.value >> port) & 1:
                self.coincident += 1
            self.env.egress.drain_at(port, cycle + self.delay)
        return result

    def detach(self):
        self.env.scoreboard.on_emit = self.on_emit


async def held_outstanding(env, port, count, factory):
    """Cells the port takes with no credit returned, offered more than it can take."""
    env.egress.set_mode("hold", [port])
    for _ in range(count):
        env.ingress.send(factory.packet(64, port=port, tc=2, src_port=4, pri=4))
    await env.wait_until(env.ingress.idle, 2_000, "single-cell packets sent")
    await env.cycles(40 * ports_of_mode(env.model.config.mode) + 100)
    return env.egress.ports[port].outstanding


async def change_mode(env, mode):
    await env.set_port_enable(0)
    await wait_drained(env, 0xFF, 2_000)
    await env.set_mode(mode)
    await env.set_port_enable((1 << ports_of_mode(mode)) - 1)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def credit_and_emission_in_one_cycle(dut):
    """In every mode and at depths 2 and 3, each credit comes back in a cycle in which the
    port emits. Both count, so the port keeps sending in every slot, and once held it
    takes exactly its depth."""
    env = LtmEnv(dut, seed=122, max_cycles=120_000)
    await env.start_and_init()
    rng = random.Random(122)
    factory = PacketFactory()
    env.egress.release_delay = (1, 8)
    summary = []
    problems = []
    for mode in (Mode.M2X100G, Mode.M4X50G, Mode.M8X25G):
        if mode == Mode.M2X100G:
            await env.bring_up(mode)
        else:
            await change_mode(env, mode)
        ports = ports_of_mode(mode)
        for depth in (2, 3):
            port = rng.randrange(ports)
            await env.set_credit_depth(port, depth)
            env.egress.set_mode("fast")
            env.egress.set_mode("manual", [port])
            coincident = CoincidentCredits(env, port, depth, ports)
            source = PacedSource(env, seed=rng.randrange(1 << 16), factory=factory)
            for tc in (1, 6):
                source.add(port, tc, rate=0.7 / ports, cap=24, lengths=(1, 256), src_port=tc, pri=tc)
            env.ingress.source = source
            await env.cycles(300 * ports)
            first = len(coincident.emissions)
            counted = coincident.coincident
            await env.cycles(400 * ports)
            window = coincident.emissions[first:]
            gaps = sorted({int(later - earlier) for earlier, later in zip(window, window[1:])})
            coincidences = coincident.coincident - counted
            source.stopped = True
            await env.wait_until(env.ingress.idle, 2_000, "source stopped")
            await env.wait_until(lambda: env.egress.ports[port].outstanding == 0, 2_000,
                                 "credits returned")
            coincident.detach()
            summary.append(f"{Mode(mode).name} port {port} depth {depth}: {len(window)} cells, gaps "
                           f"{gaps}, {coincidences} credits in the cycle of an emission")
            if gaps != [ports] or len(window) < 300:
                problems.append(f"{Mode(mode).name} port {port} depth {depth}: {len(window)} cells in "
                                f"{400 * ports} cycles with gaps {gaps} cycles between them, expected "
                                f"a cell in every slot, every {ports} cycles")
            if coincidences < 100:
                problems.append(f"{Mode(mode).name} port {port} depth {depth}: only {coincidences} "
                                f"credits met an emission")

            outstanding = await held_outstanding(env, port, depth + 6, factory)
            if outstanding != depth:
                problems.append(f"{Mode(mode).name} port {port} depth {depth}: held, the port took "
                                f"{outstanding} cells, expected {depth}")
            env.egress.set_mode("fast", [port])
            await env.quiet(queues="all", groups="touched")
            await env.set_credit_depth(port, 16)
    env.log.info("credits with emissions: %s", "; ".join(summary))
    fail_on(problems, "credit pulse and emission in one cycle")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def credit_depth_written_in_traffic(dut):
    """A held port with a full credit count: raising the depth lets exactly the difference
    out, and lowering it below the outstanding count holds the port until returned credits
    bring the count under the new depth."""
    env = LtmEnv(dut, seed=123, max_cycles=80_000)
    hooks = CycleHooks(env)
    await env.start_and_init()
    mode = Mode.M4X50G
    ports = ports_of_mode(mode)
    await env.bring_up(mode)
    port = 2
    env.egress.set_mode("fast")
    env.egress.set_mode("manual", [port])
    factory = PacketFactory()
    source = PacedSource(env, seed=123, factory=factory)
    source.add(port, 3, rate=0.5 / ports, cap=16, lengths=(1, 256), src_port=1, pri=3)
    source.add(port, 5, rate=0.5 / ports, cap=16, lengths=(1, 256), src_port=2, pri=5)
    source.add(0, 1, rate=0.5 / ports, cap=64, lengths=(1, 4000), src_port=3, pri=1)
    env.ingress.source = source
    state = env.egress.ports[port]
    problems = []

    old_depth = env.model.config.credit_depth[port]
    await env.wait_until(lambda: state.outstanding == old_depth, 2_000, "credits used up")
    await env.cycles(200)
    if state.outstanding != old_depth:
        raise ScoreboardError(f"port {port} took {state.outstanding} cells, expected {old_depth}")

    # Raise the depth with a transfer whose access cycle is known
    new_depth = old_depth + 5
    env.model.config.credit_depth[port] = new_depth
    emits = PortEmits(env)
    apb = DirectApb(env, hooks)
    before = state.emitted
    apb.start(regs.credit_depth(port), new_depth)
    await env.wait_until(lambda: not apb.busy(), 32, "CREDIT_DEPTH write")
    access = apb.result["end"] - 1
    await env.wait_until(lambda: state.outstanding == new_depth, 20 * ports, "raised depth used")
    await env.cycles(200)
    taken = state.emitted - before
    after = [int(cycle - access) for cycle in emits.cycles[port]]
    if apb.result["error"] or taken != new_depth - old_depth:
        problems.append(f"depth {old_depth} raised to {new_depth}: pslverr {apb.result['error']}, "
                        f"{taken} more cells taken, expected {new_depth - old_depth}")
    if after and (after[0] < 1 or after[0] > 4 * ports):
        problems.append(f"depth raised in access cycle {access}: first cell {after[0]} cycles after "
                        f"it, expected from the next cycle on and within four slots of the port")
    env.log.info("depth raised from %d to %d: cells %s cycles after the access cycle", old_depth,
                 new_depth, after)

    # Lower the depth below the outstanding count, then return credits one at a time
    low_depth = 2
    await env.apb.write_ok(regs.credit_depth(port), low_depth)
    env.model.config.credit_depth[port] = low_depth
    before = state.emitted
    steps = []
    for step in range(1, new_depth + 3):
        env.egress.drain_one(port)
        await env.cycles(4 * ports + 16)
        outstanding_after_credits = new_depth - step
        expected = max(0, low_depth - outstanding_after_credits)
        taken = state.emitted - before
        steps.append(taken)
        if taken != expected:
            problems.append(f"depth lowered from {new_depth} to {low_depth} with {new_depth} "
                            f"outstanding: after {step} credits {taken} cells left, expected {expected}")
            break
    env.log.info("depth lowered to %d: cells sent after each returned credit %s", low_depth, steps)

    await env.set_credit_depth(port, old_depth)
    source.stopped = True
    env.egress.set_mode("fast", [port])
    await env.quiet(queues="all", groups="all")
    fail_on(problems, "CREDIT_DEPTH written in traffic")


# Weights written in overload: classes, weights before and after, frame length
SHARE_CLASSES = (1, 2)
SHARE_WEIGHTS = ({1: 1, 2: 3}, {1: 3, 2: 1})
SHARE_QUANTA = (MIN_QUANTUM, 24_576)
SHARE_FRAME = 1500
SHARE_POINTS = 0.02
SHARE_SETTLE_CYCLES = 1_500
SHARE_WINDOW_CYCLES = 16_000


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def weights_written_in_overload(dut):
    """Two overloaded queues of one port share it 1:3, then the weights are rewritten to
    3:1 and the quantum raised while both stay backlogged. Each window's byte shares must
    follow the weights in force, within two points."""
    env = LtmEnv(dut, seed=124, max_cycles=60_000)
    await env.start_and_init()
    mode = Mode.M2X100G
    ports = ports_of_mode(mode)
    port = 1
    await env.bring_up(mode)
    queues = [queue_of(port, tc) for tc in SHARE_CLASSES]
    for tc, weight in SHARE_WEIGHTS[0].items():
        await env.set_weight(queue_of(port, tc), weight)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    source = PacedSource(env, seed=124)
    for tc in SHARE_CLASSES:
        source.add(port, tc, rate=0.8 / ports, cap=240, lengths=(SHARE_FRAME, SHARE_FRAME),
                   src_port=tc, pri=tc)
    env.ingress.source = source
    await env.cycles(4_000)

    problems = []
    summary = []
    for phase, (weights, quantum) in enumerate(zip(SHARE_WEIGHTS, SHARE_QUANTA)):
        if phase:
            for tc, weight in weights.items():
                await env.set_weight(queue_of(port, tc), weight)
            await env.set_quantum(quantum)
            await env.cycles(SHARE_SETTLE_CYCLES)
        start = list(env.model.delivered_bytes)
        lowest = min(source.occupancy(queue) for queue in queues)
        for _ in range(SHARE_WINDOW_CYCLES // 500):
            await env.cycles(500)
            lowest = min([lowest] + [source.occupancy(queue) for queue in queues])
        delivered = {queue: env.model.delivered_bytes[queue] - start[queue] for queue in queues}
        total = sum(delivered.values())
        expected = expected_shares(env.model.config.weight, queues)
        shares = {queue: delivered[queue] / total for queue in queues}
        rounds = total / (sum(weights.values()) * quantum)
        summary.append(f"weights {[env.model.config.weight[queue] for queue in queues]} quantum "
                       f"{quantum}: shares {[round(shares[queue], 4) for queue in queues]} over "
                       f"{rounds:.1f} rounds, lowest occupancy {lowest} cells")
        if lowest == 0:
            problems.append(f"phase {phase + 1}: a queue ran empty in the window")
        for queue in queues:
            if abs(shares[queue] - expected[queue]) > SHARE_POINTS:
                problems.append(f"phase {phase + 1}: queue {queue} took {shares[queue]:.4f} of the "
                                f"bytes, expected {expected[queue]:.4f} from weights "
                                f"{[env.model.config.weight[q] for q in queues]}")

    source.stopped = True
    await env.quiet(limit=40_000, queues="all", groups="all")
    env.log.info("DWRR written in overload: %s", "; ".join(summary))
    fail_on(problems, "weights and quantum written in traffic")


class ReadyWatch:
    """Cycles in which enq_ready is low."""

    def __init__(self, env, hooks):
        self.env = env
        self.low = []
        hooks.samplers.append(self.sample)

    def sample(self, cycle):
        if self.env.init_done and not read(self.env.dut.enq_ready):
            self.low.append(cycle)
        return False

    def between(self, first, last):
        return [cycle for cycle in self.low if first <= cycle < last]


def crowded_windows(low, span, allowed):
    """Windows of span cycles holding more than allowed low cycles."""
    crowded = []
    for index in range(len(low) - allowed):
        if low[index + allowed] - low[index] < span:
            crowded.append(int(low[index]))
    return crowded


def drop_stream(rng, factory, flushed_port, flushed_tc):
    """Back-to-back beats: admitted single-cell packets and every kind of dropped packet."""
    while True:
        pick = rng.random()
        if pick < 0.15:
            port = rng.randrange(2)
            tc = rng.choice([tc for tc in range(8) if (port, tc) != (flushed_port, flushed_tc)])
            yield factory.packet(64, port=port, tc=tc, src_port=rng.randrange(8), pri=rng.randrange(8))
        elif pick < 0.45:
            yield factory.packet(rng.randint(257, 1024), port=0, tc=1, discard=1, src_port=5, pri=5)
        elif pick < 0.65:
            yield factory.packet(64, port=rng.randrange(2, NUM_PORTS), tc=2)
        elif pick < 0.8:
            yield factory.packet(0, tc=3)
        elif pick < 0.9:
            yield factory.packet(100, port_mask=0)
        else:
            yield factory.packet(100, port_mask=0b1100)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def enq_ready_with_drops(dut):
    """A beat every cycle, most of them dropped. Without maintenance work enq_ready
    never falls. While a flush keeps the maintenance walker busy, it falls in at most one
    cycle of any eight."""
    env = LtmEnv(dut, seed=125, max_cycles=80_000)
    hooks = CycleHooks(env)
    freed_early = FreedEarly(env)
    await env.start_and_init()
    ready = ReadyWatch(env, hooks)
    await env.bring_up(Mode.M2X100G)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    rng = random.Random(125)
    factory = PacketFactory()
    flushed_port, flushed_tc = 1, 4
    flushed = queue_of(flushed_port, flushed_tc)

    # A paused queue of jumbo packets for the walker to free later
    env.link.pause(flushed_port, flushed_tc, True, env.cycle)
    await env.cycles(8)
    for _ in range(24):
        env.ingress.send(factory.packet(9216, port=flushed_port, tc=flushed_tc, src_port=6, pri=6))
    await env.wait_until(env.ingress.idle, 2_000, "jumbo packets sent")

    ingress = env.ingress
    ingress.max_hold = 32
    ingress.source = drop_stream(rng, factory, flushed_port, flushed_tc)
    await env.cycles(200)
    first = env.cycle
    beats = ingress.stats.beats
    await env.cycles(3_000)
    quiet_low = ready.between(first, env.cycle)
    quiet_rate = (ingress.stats.beats - beats) / (env.cycle - first)

    freed_early.queues.add(flushed)
    flush_start = env.cycle
    await start_flush(env, flushed)
    await wait_flush_done(env, flushed, 40_000)
    flush_end = env.cycle
    ingress.source = None
    free_queue(env.model, flushed)
    freed_early.queues.discard(flushed)
    flush_low = ready.between(flush_start, flush_end)
    crowded = crowded_windows(flush_low, 8, 1)
    env.link.pause(flushed_port, flushed_tc, False, env.cycle)
    await env.quiet(queues="all", groups="all")

    env.log.info("drops without maintenance work: %.3f beats per cycle, enq_ready low in %d of %d "
                 "cycles; during a flush of %d cycles: low in %d cycles, %d windows of eight cycles "
                 "with two or more", quiet_rate, len(quiet_low), 3_000, flush_end - flush_start,
                 len(flush_low), len(crowded))
    problems = []
    if quiet_low:
        problems.append(f"enq_ready low in {len(quiet_low)} cycles without maintenance work, first "
                        f"in cycles {[int(cycle) for cycle in quiet_low[:8]]}")
    if quiet_rate < 0.95:
        problems.append(f"only {quiet_rate:.3f} beats per cycle offered, the stream is not back to back")
    if crowded:
        problems.append(f"during the flush enq_ready was low twice or more within eight cycles "
                        f"{len(crowded)} times, first from cycles {crowded[:8]}")
    fail_on(problems, "enq_ready with dropped packets")


class ApbBurst:
    """APB transfers back to back: each setup phase is in the cycle after the previous
    access cycle. The cocotbext host must be idle meanwhile."""

    def __init__(self, env, hooks, transfers):
        self.dut = env.dut
        self.transfers = list(transfers)
        self.index = 0
        self.state = "setup"
        self.results = []
        self.done = False
        hooks.drivers.append(self._drive)
        hooks.samplers.append(self._sample)

    def _drive(self, cycle):
        dut = self.dut
        if self.state == "setup":
            addr, data = self.transfers[self.index]
            self.setup_cycle = cycle
            dut.psel.value = 1
            dut.penable.value = 0
            dut.paddr.value = addr
            dut.pwrite.value = int(data is not None)
            dut.pwdata.value = data or 0
            dut.pstrb.value = 0xF
            self.state = "enable"
        elif self.state == "enable":
            dut.penable.value = 1
            self.state = "access"
        elif self.state == "idle":
            for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
                getattr(dut, name).value = 0
            self.done = True
            return True
        return False

    def _sample(self, cycle):
        if self.state != "access":
            return self.state == "idle"
        if not read(self.dut.pready):
            if cycle - self.setup_cycle > 16:
                raise ScoreboardError(f"APB transfer {self.index} without pready for 16 cycles")
            return False
        addr, data = self.transfers[self.index]
        self.results.append(dict(addr=addr, data=data, setup=self.setup_cycle, access=cycle,
                                 wait_states=int(cycle - self.setup_cycle - 1),
                                 read=read(self.dut.prdata) if data is None else None,
                                 error=read(self.dut.pslverr)))
        self.index += 1
        # The next setup phase is driven in the next cycle
        self.state = "setup" if self.index < len(self.transfers) else "idle"
        return False


class LevelLog:
    """Value of one output in every cycle."""

    def __init__(self, env, hooks, handle):
        self.handle = handle
        self.values = {}
        hooks.samplers.append(self.sample)

    def sample(self, cycle):
        self.values[cycle] = read(self.handle)
        return False


class InitWatch:
    """alloc_valid and enq_ready from reset release to the cycle after init_done rises."""

    def __init__(self, env, hooks):
        self.env = env
        self.early = []
        self.rise = None
        self.at_rise = None
        self.after_rise = None
        hooks.samplers.append(self.sample)

    def sample(self, cycle):
        dut = self.env.dut
        seen = dict(alloc_valid=read(dut.alloc_valid), enq_ready=read(dut.enq_ready))
        if self.rise is None:
            if read(dut.init_done):
                self.rise = cycle
                self.at_rise = seen
            elif any(seen.values()):
                self.early.append((cycle, seen))
            return False
        self.after_rise = seen
        return True


async def burst(env, hooks, transfers):
    run = ApbBurst(env, hooks, transfers)
    await env.wait_until(lambda: run.done, 20 * len(transfers) + 16, "APB burst")
    await env.cycles(2)
    return run.results


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def apb_timing_and_irq(dut):
    """init_done timing, back-to-back APB transfers with their wait states, and irq after
    writes of INT_ENABLE and INT_STATUS."""
    env = LtmEnv(dut, seed=126, max_cycles=60_000)
    hooks = CycleHooks(env)
    init = InitWatch(env, hooks)
    await env.start_and_init()
    problems = []

    # init_done NUM_CELLS cycles after reset, give or take one; enq_ready a cycle later
    taken = init.rise - env.reset_release_cycle
    if abs(taken - env.num_cells) > 1:
        problems.append(f"init_done rose {taken} cycles after reset, expected {env.num_cells} give "
                        f"or take one")
    if init.early:
        problems.append(f"before init_done: {init.early[:4]}")
    if init.at_rise["enq_ready"]:
        problems.append("enq_ready high in the first cycle of init_done")
    await env.cycles(2)
    env.log.info("init_done %d cycles after reset; in its first cycle %s, in the next %s", taken,
                 init.at_rise, init.after_rise)

    # Back-to-back transfers: a write is seen by the read right behind it
    await env.bring_up(Mode.M2X100G)
    env.ingress.send(PacketFactory().packet(600, port=0, tc=2, src_port=3, pri=3))
    env.egress.set_mode("hold")
    await env.cycles(100)
    # Port 0 owes credits, so it is not drained: rewriting the mode and a set enable bit
    # is accepted, changing the mode is refused
    transfers = [
        # (address, data to write or None, value read or None, pslverr)
        (regs.dwrr_weight(9), 77, None, 0),
        (regs.dwrr_weight(9), None, 77, 0),
        (regs.queue_stats(9)[0], None, 0, 0),
        (regs.MODE, None, int(Mode.M2X100G), 0),
        (regs.credit_depth(5), 9, None, 0),
        (regs.credit_depth(5), None, 9, 0),
        (regs.group_stats(group_of(3, 3))[1], None, 3, 0),
        (regs.queue_stats(2)[2], None, 0, 0),
        (regs.MODE, int(Mode.M2X100G), None, 0),
        (regs.MODE, int(Mode.M4X50G), None, 1),
        (regs.MODE, None, int(Mode.M2X100G), 0),
        (regs.PORT_ENABLE, 0b11, None, 0),
        (regs.PORT_ENABLE, None, 0b11, 0),
        (regs.PORT_DRAINED, None, 0xFE, 0),
        (regs.dwrr_weight(9), 1, None, 0),
        (regs.credit_depth(5), 16, None, 0),
        (regs.credit_depth(5), None, 16, 0),
        (regs.INT_ENABLE, 0, None, 0),
        (regs.INT_ENABLE, None, 0, 0),
    ]
    stats = {regs.queue_stats(9)[0], regs.group_stats(group_of(3, 3))[1], regs.queue_stats(2)[2]}
    results = await burst(env, hooks, [(addr, data) for addr, data, _, _ in transfers])
    for index, (result, (addr, data, value, error)) in enumerate(zip(results, transfers)):
        wait_states = 1 if addr in stats else 0
        label = f"transfer {index + 1} ({'read' if data is None else 'write'} of 0x{addr:04x})"
        if result["error"] != error or result["wait_states"] != wait_states:
            problems.append(f"{label}: pslverr {result['error']}, {result['wait_states']} wait states, "
                            f"expected {error} and {wait_states}")
        if value is not None and result["read"] != value:
            problems.append(f"{label}: read 0x{result['read']:x}, expected 0x{value:x}")
        if index and result["setup"] != results[index - 1]["access"] + 1:
            problems.append(f"{label}: setup in cycle {result['setup']}, not right after the access "
                            f"cycle {results[index - 1]['access']} of the transfer before")
    env.egress.set_mode("fast")
    await env.quiet(queues="all", groups="all")

    # Two sticky bits, then irq from an INT_ENABLE write and a clear of one bit
    irq = LevelLog(env, hooks, dut.irq)
    env.egress.force(credit_mask=0b10)
    env.ingress.send(PacketFactory().orphan(1))
    await env.cycles(16)
    env.model.set_status("CREDIT_OVER")
    credit_over = 1 << 8
    apb = DirectApb(env, hooks)
    for addr, data, before, after in ((regs.INT_ENABLE, credit_over, 0, 1),
                                      (regs.INT_STATUS, credit_over, 1, 0)):
        apb.start(addr, data)
        await env.wait_until(lambda: not apb.busy(), 32, "INT write")
        await env.cycles(4)
        access = apb.result["end"] - 1
        seen = [irq.values.get(access + offset) for offset in range(4)]
        wanted = [before, before, after, after]
        if seen != wanted or apb.result["error"]:
            problems.append(f"write of 0x{data:x} to 0x{addr:04x} with access cycle {access}: irq "
                            f"{seen} in that cycle and the three after it, expected {wanted}")
        if addr == regs.INT_ENABLE:
            env.int_enable = data
        else:
            env.model.clear_status(data)

    # A credit pulse with nothing outstanding, driven in a known cycle, raises irq again
    pulse = []

    def credit_pulse(cycle):
        env.egress.credit.set(0b1)
        pulse.append(cycle)
        return True

    hooks.drivers.append(credit_pulse)
    await env.cycles(12)
    env.model.set_status("CREDIT_OVER")
    rise = min((cycle for cycle, value in irq.values.items() if cycle > pulse[0] and value),
               default=None)
    env.log.info("credit pulse with nothing outstanding in cycle %d, irq high from %s cycles later",
                 pulse[0], "never" if rise is None else int(rise - pulse[0]))
    if rise is None:
        problems.append("irq did not rise after a credit pulse with nothing outstanding and "
                        "CREDIT_OVER enabled")
    await env.apb.write_ok(regs.INT_STATUS, credit_over)
    env.model.clear_status(credit_over)

    # The clear leaves the other bit set, and writing zero clears nothing
    await env.apb.write_ok(regs.INT_STATUS, 0)
    status = await env.apb.read_ok(regs.INT_STATUS)
    if status != env.model.status:
        problems.append(f"INT_STATUS 0x{status:03x} after clearing bit 8 alone, expected "
                        f"0x{env.model.status:03x}")
    await env.quiet(queues="all", groups="all")
    fail_on(problems, "APB timing and irq")
